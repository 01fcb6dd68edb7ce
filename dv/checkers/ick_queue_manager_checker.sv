// =============================================================================
// ick_queue_manager_checker.sv : queue manager handshake and invariant checks
// =============================================================================
`include "ick_defs.vh"

module ick_queue_manager_checker #(
    `include "ick_params.vh"
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire                              init_done,
    input wire [            `ICK_LANES-1:0] app_ready,
    input wire [            `ICK_LANES-1:0] lnk_wr_valid,
    input wire [     `ICK_LANES*BANK_W-1:0] lnk_wr_bank,
    input wire [             NUM_BANKS-1:0] lnk_rd_en,
    input wire [      NUM_BANKS*BANK_W-1:0] lnk_rd_bank,
    input wire [            NUM_QUEUES-1:0] q_ready,
    input wire [            `ICK_LANES-1:0] rm_valid,
    input wire [    `ICK_LANES*QUEUE_W-1:0] rm_queue,
    input wire [            `ICK_LANES-1:0] append_valid_reg,
    input wire [`ICK_LANES*(QUEUE_W+2)-1:0] append_subq_reg,
    input wire [            `ICK_POOLS-1:0] pool_pop,
    input wire [            `ICK_POOLS-1:0] pool_avail
);

  localparam SUBQ_W = QUEUE_W + 2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Append handshake
  // ---------------------------------------------------------------------------
  a_ready_order :
  assert property (app_ready[1] |-> app_ready[0])
  else $error("app_ready[1] high without app_ready[0]");

  a_ready_after_init :
  assert property (!init_done |-> (app_ready == 2'b00))
  else $error("app_ready high before init_done");

  a_ready_both_pools :
  assert property (init_done && (&pool_avail) |-> (app_ready == 2'b11))
  else $error("app_ready not both high while both pools have descriptors");

  a_init_done_holds :
  assert property (init_done |=> init_done)
  else $error("init_done fell without a reset");

  a_append_pools_differ :
  assert property ((&append_valid_reg) |-> (append_subq_reg[0] != append_subq_reg[SUBQ_W]))
  else $error("two appends of one cycle in one pool");

  a_pop_available :
  assert property ((pool_pop & ~pool_avail) == '0)
  else $error("descriptor popped from an empty free list");

  // ---------------------------------------------------------------------------
  // Removals
  // ---------------------------------------------------------------------------
  a_ready_idle_in_init :
  assert property (!init_done |-> (q_ready == '0))
  else $error("q_ready high before init_done");

  a_removal_distinct :
  assert property ((&rm_valid) |-> (rm_queue[0+:QUEUE_W] != rm_queue[QUEUE_W+:QUEUE_W]))
  else $error("both removal ports took one queue");

  genvar lane;
  genvar bank;
  generate
    for (lane = 0; lane < `ICK_LANES; lane = lane + 1) begin : g_lane
      a_removal_ready :
      assert property (rm_valid[lane] |-> q_ready[rm_queue[lane*QUEUE_W+:QUEUE_W]])
      else $error("removal port %0d took queue that was not ready", lane);
    end

    // -------------------------------------------------------------------------
    // Link memory ports
    // -------------------------------------------------------------------------
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      a_read_bank :
      assert property (lnk_rd_en[bank] |-> (lnk_rd_bank[bank*BANK_W+:BANK_W] == bank))
      else $error("link read of bank %0d with another bank's address", bank);
    end
  endgenerate

  a_write_banks_differ :
  assert property ((&lnk_wr_valid) |-> (lnk_wr_bank[0+:BANK_W] != lnk_wr_bank[BANK_W+:BANK_W]))
  else $error("two link writes in one bank");

endmodule

bind ick_queue_manager ick_queue_manager_checker #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_CLASSES  (NUM_CLASSES),
    .NUM_CELLS    (NUM_CELLS),
    .MAX_PKT_CELLS(MAX_PKT_CELLS),
    .DESC_PER_POOL(DESC_PER_POOL)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .app_ready(app_ready),
    .lnk_wr_valid(lnk_wr_valid),
    .lnk_wr_bank({lnk_wr_addr[CELL_W+:BANK_W], lnk_wr_addr[0+:BANK_W]}),
    .lnk_rd_en(lnk_rd_en),
    .lnk_rd_bank({
      lnk_rd_addr[3*CELL_W+:BANK_W],
      lnk_rd_addr[2*CELL_W+:BANK_W],
      lnk_rd_addr[CELL_W+:BANK_W],
      lnk_rd_addr[0+:BANK_W]
    }),
    .q_ready(q_ready),
    .rm_valid(rm_valid),
    .rm_queue(rm_queue),
    .append_valid_reg(append_valid_reg),
    .append_subq_reg(append_subq_reg),
    .pool_pop(pool_pop),
    .pool_avail(pool_avail)
);
