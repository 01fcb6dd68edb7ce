// =============================================================================
// ick_egress_checker.sv : bound assertions for the egress scheduler
// =============================================================================
`include "ick_defs.vh"

// The unit's checkers share one file, so the module names differ from it
/* verilator lint_off DECLFILENAME */

module ick_egress_checker #(
    `include "ick_params.vh"
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [        NUM_QUEUES-1:0] q_ready,
    input logic [        `ICK_LANES-1:0] rm_valid,
    input logic [`ICK_LANES*QUEUE_W-1:0] rm_queue,
    input logic [         NUM_BANKS-1:0] lnk_rd_en,
    // Only the bank bits of each read address are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  NUM_BANKS*CELL_W-1:0] lnk_rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [        `ICK_LANES-1:0] m_deq_valid,
    input logic [ `ICK_LANES*PORT_W-1:0] m_deq_port,
    input logic [ `ICK_LANES*CELL_W-1:0] m_deq_cell,
    input logic [        `ICK_LANES-1:0] m_deq_sop,
    input logic [        `ICK_LANES-1:0] m_deq_eop,
    input logic [ `ICK_LANES*COPY_W-1:0] deq_copies,
    input logic [         NUM_PORTS-1:0] pick_valid,
    input logic [         NUM_PORTS-1:0] pick_grant,
    input logic [         NUM_PORTS-1:0] link_req,
    input logic [         NUM_PORTS-1:0] link_grant,
    input logic [         NUM_PORTS-1:0] head_valid,
    input logic [         NUM_PORTS-1:0] head_pop,
    input logic [         NUM_PORTS-1:0] err_credit_overflow
);

  // ===========================================================================
  // Handshakes between the engines and the arbiters
  // ===========================================================================
  assert property (@(posedge clk) disable iff (!rst_n) (pick_grant & ~pick_valid) == '0)
  else $error("removal granted to a port without a pick");

  assert property (@(posedge clk) disable iff (!rst_n) (link_grant & ~link_req) == '0)
  else $error("link read granted to a port without a request");

  assert property (@(posedge clk) disable iff (!rst_n) (head_pop & ~head_valid) == '0)
  else $error("head popped from a port without a ready cell and credit");

  assert property (@(posedge clk) disable iff (!rst_n) $countones(head_pop) <= `ICK_LANES)
  else $error("more than two heads popped in one cycle");

  // ===========================================================================
  // Removal lanes
  // ===========================================================================
  genvar lane;
  generate
    for (lane = 0; lane < `ICK_LANES; lane = lane + 1) begin : g_lane
      assert property (@(posedge clk) disable iff (!rst_n)
          rm_valid[lane] |-> q_ready[rm_queue[lane*QUEUE_W+:QUEUE_W]])
      else $error("removal lane %0d names a queue that is not ready", lane);
    end
  endgenerate

  assert property (@(posedge clk) disable iff (!rst_n)
      (rm_valid == 2'b11) |-> (rm_queue[0+:QUEUE_W] != rm_queue[QUEUE_W+:QUEUE_W]))
  else $error("both removal lanes name one queue");

  // The port schedulers rely on a queue staying ready until it is removed from
  logic [NUM_QUEUES-1:0] removed;
  logic [NUM_QUEUES-1:0] removed_reg;
  logic [NUM_QUEUES-1:0] q_ready_reg;
  logic                  history_reg;

  always_comb begin
    removed = '0;
    for (int index = 0; index < `ICK_LANES; index++) begin
      if (rm_valid[index]) removed[rm_queue[index*QUEUE_W+:QUEUE_W]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) history_reg <= 1'b0;
    else history_reg <= 1'b1;
    removed_reg <= removed;
    q_ready_reg <= q_ready;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      history_reg |-> (q_ready_reg & ~q_ready & ~removed_reg) == '0)
  else $error("q_ready fell on queues %h without a removal", q_ready_reg & ~q_ready & ~removed_reg);

  // ===========================================================================
  // Link reads
  // ===========================================================================
  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      assert property (@(posedge clk) disable iff (!rst_n)
          lnk_rd_en[bank] |-> (lnk_rd_addr[bank*CELL_W+:BANK_W] == bank))
      else $error("link read on bank %0d for a cell of another bank", bank);
    end
  endgenerate

  // ===========================================================================
  // Dequeue lanes
  // ===========================================================================
  wire [CELL_W-1:0] cell_zero = m_deq_cell[0+:CELL_W];
  wire [CELL_W-1:0] cell_one = m_deq_cell[CELL_W+:CELL_W];

  assert property (@(posedge clk) disable iff (!rst_n)
      (m_deq_valid == 2'b11) |-> (m_deq_port[0+:PORT_W] != m_deq_port[PORT_W+:PORT_W]))
  else $error("both dequeue lanes carry one port");

  assert property (@(posedge clk) disable iff (!rst_n) m_deq_valid[1] |-> m_deq_valid[0])
  else $error("dequeue lane 1 used while lane 0 is idle");

  assert property (@(posedge clk) disable iff (!rst_n)
      ((m_deq_valid == 2'b11) && (deq_copies[0+:COPY_W] > 1) &&
       (deq_copies[COPY_W+:COPY_W] > 1) &&
       (cell_zero[BANK_W-1:0] == cell_one[BANK_W-1:0])) |-> (cell_zero == cell_one))
  else $error("two multicast cells of one bank dequeued together");

  // Copies are framed sop to eop on each port
  logic [NUM_PORTS-1:0] in_copy_reg;
  logic [NUM_PORTS-1:0] in_copy_next;
  logic [NUM_PORTS-1:0] sop_error;

  always_comb begin
    in_copy_next = in_copy_reg;
    sop_error    = '0;
    for (int index = 0; index < `ICK_LANES; index++) begin
      if (m_deq_valid[index]) begin
        if (m_deq_sop[index] == in_copy_reg[m_deq_port[index*PORT_W+:PORT_W]]) begin
          sop_error[m_deq_port[index*PORT_W+:PORT_W]] = 1'b1;
        end
        in_copy_next[m_deq_port[index*PORT_W+:PORT_W]] = !m_deq_eop[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) in_copy_reg <= '0;
    else in_copy_reg <= in_copy_next;
  end

  assert property (@(posedge clk) disable iff (!rst_n) sop_error == '0)
  else $error("copy framing broken on ports %h", sop_error);

  // ===========================================================================
  // Reset
  // ===========================================================================
  assert property (@(posedge clk) !rst_n |=> (m_deq_valid == '0) && (rm_valid == '0) &&
      (lnk_rd_en == '0) && (err_credit_overflow == '0))
  else $error("egress output active after a reset cycle");

endmodule

bind ick_egress ick_egress_checker #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_CLASSES  (NUM_CLASSES),
    .NUM_CELLS    (NUM_CELLS),
    .MAX_PKT_CELLS(MAX_PKT_CELLS),
    .DESC_PER_POOL(DESC_PER_POOL)
) u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .q_ready            (q_ready),
    .rm_valid           (rm_valid),
    .rm_queue           (rm_queue),
    .lnk_rd_en          (lnk_rd_en),
    .lnk_rd_addr        (lnk_rd_addr),
    .m_deq_valid        (m_deq_valid),
    .m_deq_port         (m_deq_port),
    .m_deq_cell         (m_deq_cell),
    .m_deq_sop          (m_deq_sop),
    .m_deq_eop          (m_deq_eop),
    .deq_copies         (deq_copies),
    .pick_valid         (pick_valid),
    .pick_grant         (pick_grant),
    .link_req           (link_req),
    .link_grant         (link_grant),
    .head_valid         (head_valid),
    .head_pop           (head_pop),
    .err_credit_overflow(err_credit_overflow)
);

// =============================================================================
// Port engine invariants
// =============================================================================
module ick_egress_port_checker #(
    `include "ick_params.vh"
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         1:0] packets_reg,
    input logic [         2:0] fill_reg,
    input logic                push,
    input logic                head_pop,
    input logic                head_valid,
    input logic                head_sop,
    input logic                head_eop,
    input logic                desc_valid,
    input logic                next_valid_reg,
    input logic                load_next,
    input logic                load_desc,
    input logic                pick_valid,
    input logic                pick_grant,
    input logic [ CLASS_W-1:0] pick_class,
    input logic                link_req,
    input logic                link_grant,
    input logic [CREDIT_W-1:0] credit_reg,
    input logic [CREDIT_W-1:0] cfg_credit_limit
);

  localparam CELL_SLOTS = 4;
  localparam PACKET_SLOTS = 2;

  // ---------------------------------------------------------------------------
  // Ready-cell FIFO
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) fill_reg <= CELL_SLOTS)
  else $error("ready-cell FIFO holds more than %0d cells", CELL_SLOTS);

  assert property (@(posedge clk) disable iff (!rst_n)
      (fill_reg == CELL_SLOTS) && push |-> head_pop)
  else $error("push into a full ready-cell FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) (fill_reg == 0) |-> !head_valid)
  else $error("head offered from an empty FIFO");

  // ---------------------------------------------------------------------------
  // Prefetch and removal
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) packets_reg <= PACKET_SLOTS)
  else $error("more than %0d packets held by one port", PACKET_SLOTS);

  assert property (@(posedge clk) disable iff (!rst_n) desc_valid && next_valid_reg |-> load_next)
  else $error("descriptor arrived while the prefetch slot was full");

  assert property (@(posedge clk) disable iff (!rst_n) load_next |-> !load_desc)
  else $error("two descriptors loaded into the walk at once");

  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && !pick_grant |=> pick_valid && $stable(
      pick_class
  ))
  else $error("pending pick withdrawn or changed");

  assert property (@(posedge clk) disable iff (!rst_n) link_req && !link_grant |=> link_req)
  else $error("link request withdrawn before its grant");

  // A pick needs a credit and room for one more packet
  logic pick_allowed;
  assign pick_allowed = (credit_reg != 0) && (packets_reg < PACKET_SLOTS);

  assert property (@(posedge clk) disable iff (!rst_n) $rose(pick_valid) |-> $past(pick_allowed))
  else $error("pick raised without a credit or without room in the engine");

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> (credit_reg != 0))
  else $error("cell sent without a credit");

  assert property (@(posedge clk) disable iff (!rst_n) $stable(
      cfg_credit_limit
  ) && ($past(
      credit_reg
  ) <= cfg_credit_limit) |-> (credit_reg <= cfg_credit_limit))
  else $error("credit counter above its limit");

  assert property (@(posedge clk) disable iff (!rst_n)
      head_pop && !head_eop |=> !head_sop || (fill_reg == 0))
  else $error("copy interleaved inside the port");

endmodule

bind ick_egress_port ick_egress_port_checker #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_CLASSES  (NUM_CLASSES),
    .NUM_CELLS    (NUM_CELLS),
    .MAX_PKT_CELLS(MAX_PKT_CELLS),
    .DESC_PER_POOL(DESC_PER_POOL)
) u_port_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .packets_reg     (packets_reg),
    .fill_reg        (fill_reg),
    .push            (push),
    .head_pop        (head_pop),
    .head_valid      (head_valid),
    .head_sop        (head_sop),
    .head_eop        (head_eop),
    .desc_valid      (desc_valid),
    .next_valid_reg  (next_valid_reg),
    .load_next       (load_next),
    .load_desc       (load_desc),
    .pick_valid      (pick_valid),
    .pick_grant      (pick_grant),
    .pick_class      (pick_class),
    .link_req        (link_req),
    .link_grant      (link_grant),
    .credit_reg      (credit_reg),
    .cfg_credit_limit(cfg_credit_limit)
);

// =============================================================================
// Scheduler invariants
// =============================================================================
module ick_egress_sched_checker #(
    `include "ick_params.vh"
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic signed [`ICK_DEFICIT_W-1:0] picked_deficit,
    input logic signed [`ICK_DEFICIT_W-1:0] charged_deficit,
    input logic                             desc_valid,
    input logic                             step,
    input logic                             pick_valid,
    input logic                             pick_grant
);

  // The removal follows its grant by one cycle, then q_ready needs four more
  localparam SETTLE_GAP = 5;

  // A pick is charged only while its deficit is positive
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> (picked_deficit > 0))
  else $error("packet charged to a queue without a positive deficit");

  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid |-> (charged_deficit >= 1 - MAX_PKT_CELLS))
  else $error("deficit fell below 1 - MAX_PKT_CELLS");

  assert property (@(posedge clk) disable iff (!rst_n) pick_grant |-> pick_valid)
  else $error("removal grant without a pick");

  // ---------------------------------------------------------------------------
  // Pick rule
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) pick_grant |=> !pick_valid [* SETTLE_GAP])
  else $error("next pick raised before the removed queue's readiness settled");

  assert property (@(posedge clk) disable iff (!rst_n) !(desc_valid && step))
  else $error("deficit charge and scheduling step in one cycle");

endmodule

bind ick_egress_sched ick_egress_sched_checker #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_CLASSES  (NUM_CLASSES),
    .NUM_CELLS    (NUM_CELLS),
    .MAX_PKT_CELLS(MAX_PKT_CELLS),
    .DESC_PER_POOL(DESC_PER_POOL)
) u_sched_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .picked_deficit (picked_deficit),
    .charged_deficit(charged_deficit),
    .desc_valid     (desc_valid),
    .step           (step),
    .pick_valid     (pick_valid),
    .pick_grant     (pick_grant)
);
