// =============================================================================
// ick_queue_manager_checker.sv : queue manager input rules and invariants
// =============================================================================
`include "ick_defs.vh"

module ick_queue_manager_checker #(
    `include "ick_params.vh"
) (
    input wire                                                           clk,
    input wire                                                           rst_n,
    input wire                                                           init_done,
    // Append ports
    input wire [                                         `ICK_LANES-1:0] app_valid,
    input wire [                                         `ICK_LANES-1:0] app_ready,
    input wire [                                 `ICK_LANES*QUEUE_W-1:0] app_queue,
    input wire [                                         `ICK_LANES-1:0] app_lane,
    input wire [                                   `ICK_LANES*SEQ_W-1:0] app_seq,
    // Link ports
    input wire [                                         `ICK_LANES-1:0] lnk_wr_valid,
    input wire [                                  `ICK_LANES*BANK_W-1:0] lnk_wr_bank,
    input wire [                                          NUM_BANKS-1:0] lnk_rd_en,
    input wire [                                   NUM_BANKS*BANK_W-1:0] lnk_rd_bank,
    // Removal ports
    input wire [                                         NUM_QUEUES-1:0] q_ready,
    input wire [                                         `ICK_LANES-1:0] rm_valid,
    input wire [                                 `ICK_LANES*QUEUE_W-1:0] rm_queue,
    // Pipeline registers
    input wire [                                         `ICK_LANES-1:0] append_valid_reg,
    input wire [                             `ICK_LANES*(QUEUE_W+2)-1:0] append_subq_reg,
    input wire [                                         `ICK_LANES-1:0] removal_valid_reg,
    input wire [                             `ICK_LANES*(QUEUE_W+2)-1:0] removal_subq_reg,
    input wire [                                  `ICK_LANES*DESC_W-1:0] removal_next_reg,
    input wire [                                         `ICK_POOLS-1:0] pool_pop,
    input wire [                                         `ICK_POOLS-1:0] pool_avail,
    // Sub-queue state
    input wire [                                       4*NUM_QUEUES-1:0] head_valid,
    input wire [                                       4*NUM_QUEUES-1:0] empty,
    input wire [                                             DESC_W-1:0] tail           [0:4*NUM_QUEUES-1],
    input wire [                                             DESC_W-1:0] head_desc      [0:4*NUM_QUEUES-1],
    input wire [CELL_W+LEN_W+COPY_W+1+GROUP_W+SEQ_W+DESC_W-1:0]          head_entry     [0:4*NUM_QUEUES-1],
    input wire [                                              SEQ_W-1:0] depart         [  0:NUM_QUEUES-1],
    input wire [                                                    1:0] select         [  0:NUM_QUEUES-1],
    // Free descriptor lists
    input wire [                                         `ICK_POOLS-1:0] list_init_done,
    input wire [                                `ICK_POOLS*DESC_W-1:0] list_wr_pos,
    input wire [                                `ICK_POOLS*DESC_W-1:0] list_rd_pos,
    input wire [                            `ICK_POOLS*(DESC_W+1)-1:0] list_count,
    input wire [                            `ICK_POOLS*(DESC_W+1)-1:0] list_free_count,
    input wire [                                         `ICK_POOLS-1:0] list_fetch_pending,
    input wire [                                       `ICK_POOLS*2-1:0] list_prefetch_head,
    input wire [                                       `ICK_POOLS*2-1:0] list_prefetch_tail,
    input wire [                                       `ICK_POOLS*3-1:0] list_prefetch_count
);

  localparam L = `ICK_LANES;
  localparam POOLS = `ICK_POOLS;
  localparam NUM_SUBQ = 4 * NUM_QUEUES;
  localparam SUBQ_W = QUEUE_W + 2;
  localparam [DESC_W:0] FREE_DESCS = (DESC_W + 1)'(DESC_PER_POOL - 2 * NUM_QUEUES);
  localparam [SEQ_W-1:0] WINDOW = SEQ_W'(NUM_CELLS);
  localparam [QUEUE_W:0] QUEUES = (QUEUE_W + 1)'(NUM_QUEUES);

  // Held bit of a queue and the low bits of a number
  function automatic integer slot;
    input [QUEUE_W-1:0] queue_index;
    input [CELL_W-1:0] low;
    begin
      slot = 32'(queue_index) * NUM_CELLS + 32'(low);
    end
  endfunction

  // ===========================================================================
  // Model of the appended numbers
  // ===========================================================================
  // Every admitted copy holds at least one cell until it leaves, so the
  // numbers appended to a queue and not yet removed lie within NUM_CELLS of
  // its departure number, and their low CELL_W bits tell them apart.
  /* verilator lint_off PROCASSINIT */
  reg                             armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  reg  [   NUM_QUEUES*SEQ_W-1:0] depart_model;
  reg                             held         [0:NUM_QUEUES*NUM_CELLS-1];
  reg  [ NUM_QUEUES*L*SEQ_W-1:0] last_seq;
  reg  [       NUM_QUEUES*L-1:0] last_valid;

  wire [    L-1:0] app_fire = app_valid & app_ready;
  wire [QUEUE_W-1:0] app_queue_0 = app_queue[0+:QUEUE_W];
  wire [QUEUE_W-1:0] app_queue_1 = app_queue[QUEUE_W+:QUEUE_W];
  wire [QUEUE_W-1:0] rm_queue_0 = rm_queue[0+:QUEUE_W];
  wire [QUEUE_W-1:0] rm_queue_1 = rm_queue[QUEUE_W+:QUEUE_W];
  wire [  SEQ_W-1:0] app_seq_0 = app_seq[0+:SEQ_W];
  wire [  SEQ_W-1:0] app_seq_1 = app_seq[SEQ_W+:SEQ_W];
  wire live = armed && rst_n;

  // Queue indices are clipped for the look-ups, and a_in_*_queue flags a
  // queue outside the block.
  wire [QUEUE_W-1:0] look_0 = ({1'b0, app_queue_0} < QUEUES) ? app_queue_0 : '0;
  wire [QUEUE_W-1:0] look_1 = ({1'b0, app_queue_1} < QUEUES) ? app_queue_1 : '0;
  wire [  SEQ_W-1:0] offset_0 = app_seq_0 - depart_model[look_0*SEQ_W+:SEQ_W];
  wire [  SEQ_W-1:0] offset_1 = app_seq_1 - depart_model[look_1*SEQ_W+:SEQ_W];

  // The last number of each queue and origin lane, while it is still held
  wire [SEQ_W-1:0] last_0 = last_seq[(look_0*L+app_lane[0])*SEQ_W+:SEQ_W];
  wire [SEQ_W-1:0] last_1 = last_seq[(look_1*L+app_lane[1])*SEQ_W+:SEQ_W];
  wire [SEQ_W-1:0] last_offset_0 = last_0 - depart_model[look_0*SEQ_W+:SEQ_W];
  wire [SEQ_W-1:0] last_offset_1 = last_1 - depart_model[look_1*SEQ_W+:SEQ_W];

  // Held bits that the properties read are looked up here, so that a
  // simulator samples these bits for the assertions rather than copying the
  // whole held array on every edge. The lane bits are kept in an unpacked
  // array because a packed one is folded back into the assertions.
  reg                   lane_held [4];
  reg  [NUM_QUEUES-1:0] next_held;
  reg  [  NUM_SUBQ-1:0] head_held;

  always_comb begin
    integer entry;
    lane_held[0] = held[slot(look_0, app_seq_0[CELL_W-1:0])];
    lane_held[1] = held[slot(look_1, app_seq_1[CELL_W-1:0])];
    lane_held[2] = held[slot(look_0, last_0[CELL_W-1:0])];
    lane_held[3] = held[slot(look_1, last_1[CELL_W-1:0])];
    next_held    = {NUM_QUEUES{1'b0}};
    head_held    = {NUM_SUBQ{1'b0}};
    for (entry = 0; entry < NUM_QUEUES; entry = entry + 1)
      next_held[entry] = held[slot(QUEUE_W'(entry), depart_model[entry*SEQ_W+:CELL_W])];
    for (entry = 0; entry < NUM_SUBQ; entry = entry + 1)
      head_held[entry] = held[slot(QUEUE_W'(entry / 4), head_entry[entry][DESC_W+:CELL_W])];
  end

  wire fresh_0 = !lane_held[0];
  wire fresh_1 = !lane_held[1];
  wire last_held_0 = last_valid[look_0*L+app_lane[0]] && (last_offset_0 < WINDOW) && lane_held[2];
  wire last_held_1 = last_valid[look_1*L+app_lane[1]] && (last_offset_1 < WINDOW) && lane_held[3];
  wire same_lane = (app_queue_0 == app_queue_1) && (app_lane[0] == app_lane[1]);

  wire [L-1:0] rm_fire = rm_valid;
  wire [QUEUE_W-1:0] rm_look_0 = ({1'b0, rm_queue_0} < QUEUES) ? rm_queue_0 : '0;
  wire [QUEUE_W-1:0] rm_look_1 = ({1'b0, rm_queue_1} < QUEUES) ? rm_queue_1 : '0;

  always @(posedge clk) begin
    integer index;
    if (!rst_n) begin
      armed <= 1'b1;
      depart_model <= '0;
      last_valid   <= '0;
      for (index = 0; index < NUM_QUEUES * NUM_CELLS; index = index + 1) held[index] <= 1'b0;
    end else begin
      if (rm_fire[0]) begin
        depart_model[rm_look_0*SEQ_W+:SEQ_W] <= depart_model[rm_look_0*SEQ_W+:SEQ_W] + 1'b1;
        held[slot(rm_look_0, depart_model[rm_look_0*SEQ_W+:CELL_W])] <= 1'b0;
      end
      if (rm_fire[1]) begin
        depart_model[rm_look_1*SEQ_W+:SEQ_W] <= depart_model[rm_look_1*SEQ_W+:SEQ_W] + 1'b1;
        held[slot(rm_look_1, depart_model[rm_look_1*SEQ_W+:CELL_W])] <= 1'b0;
      end
      if (app_fire[0]) begin
        held[slot(look_0, app_seq_0[CELL_W-1:0])] <= 1'b1;
        last_seq[(look_0*L+app_lane[0])*SEQ_W+:SEQ_W] <= app_seq_0;
        last_valid[look_0*L+app_lane[0]] <= 1'b1;
      end
      if (app_fire[1]) begin
        held[slot(look_1, app_seq_1[CELL_W-1:0])] <= 1'b1;
        last_seq[(look_1*L+app_lane[1])*SEQ_W+:SEQ_W] <= app_seq_1;
        last_valid[look_1*L+app_lane[1]] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Input rules
  // ===========================================================================
  // ---------------------------------------------------------------------------
  // Appends from the multicast unit
  // ---------------------------------------------------------------------------
  a_in_append_queue_0 :
  assert property (@(posedge clk) !live || !app_fire[0] || ({1'b0, app_queue_0} < QUEUES));

  a_in_append_queue_1 :
  assert property (@(posedge clk) !live || !app_fire[1] || ({1'b0, app_queue_1} < QUEUES));

  a_in_append_window_0 :
  assert property (@(posedge clk) !live || !app_fire[0] || (offset_0 < WINDOW));

  a_in_append_window_1 :
  assert property (@(posedge clk) !live || !app_fire[1] || (offset_1 < WINDOW));

  a_in_append_fresh_0 :
  assert property (@(posedge clk) !live || !app_fire[0] || fresh_0);

  a_in_append_fresh_1 :
  assert property (@(posedge clk) !live || !app_fire[1] || fresh_1);

  a_in_append_pair_fresh :
  assert property (@(posedge clk) !live || !(&app_fire) || (app_queue_0 != app_queue_1) ||
                   (app_seq_0 != app_seq_1));

  a_in_append_order_0 :
  assert property (@(posedge clk) !live || !app_fire[0] || !last_held_0 ||
                   (offset_0 > last_offset_0));

  a_in_append_order_1 :
  assert property (@(posedge clk) !live || !app_fire[1] || !last_held_1 ||
                   (offset_1 > last_offset_1));

  a_in_append_pair_order :
  assert property (@(posedge clk) !live || !(&app_fire) || !same_lane || (offset_1 > offset_0));

  // ---------------------------------------------------------------------------
  // Removals from the egress
  // ---------------------------------------------------------------------------
  a_in_removal_queue_0 :
  assert property (@(posedge clk) !live || !rm_valid[0] || ({1'b0, rm_queue_0} < QUEUES));

  a_in_removal_queue_1 :
  assert property (@(posedge clk) !live || !rm_valid[1] || ({1'b0, rm_queue_1} < QUEUES));

  a_in_removal_ready_0 :
  assert property (@(posedge clk) !live || !rm_valid[0] || q_ready[rm_look_0]);

  a_in_removal_ready_1 :
  assert property (@(posedge clk) !live || !rm_valid[1] || q_ready[rm_look_1]);

  a_in_removal_distinct :
  assert property (@(posedge clk) !live || !(&rm_valid) || (rm_queue_0 != rm_queue_1));

  // ---------------------------------------------------------------------------
  // Link ports from the grant engines and the egress
  // ---------------------------------------------------------------------------
  genvar lane;
  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      a_in_read_bank :
      assert property (@(posedge clk) !live || !lnk_rd_en[bank] ||
                       (lnk_rd_bank[bank*BANK_W+:BANK_W] == bank));
    end
  endgenerate

  a_in_write_banks_differ :
  assert property (@(posedge clk) !live || !(&lnk_wr_valid) ||
                   (lnk_wr_bank[0+:BANK_W] != lnk_wr_bank[BANK_W+:BANK_W]));

  // ===========================================================================
  // Outputs
  // ===========================================================================
  a_ready_order :
  assert property (@(posedge clk) !live || !app_ready[1] || app_ready[0]);

  a_ready_after_init :
  assert property (@(posedge clk) !live || init_done || (app_ready == '0));

  a_ready_both_pools :
  assert property (@(posedge clk) !live || !(init_done && (&pool_avail)) || (&app_ready));

  a_queues_idle_in_init :
  assert property (@(posedge clk) !live || init_done || (q_ready == '0));

  a_pop_available :
  assert property (@(posedge clk) !live || ((pool_pop & ~pool_avail) == '0));

  a_append_pools_differ :
  assert property (@(posedge clk) !live || !(&append_valid_reg) ||
                   (append_subq_reg[0] != append_subq_reg[SUBQ_W]));

  // A ready queue holds its next departure number, so no entry leaves twice
  // and none leaves ahead of an older one.
  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      a_ready_held :
      assert property (@(posedge clk) !live || !q_ready[queue] || next_held[queue]);

      // -----------------------------------------------------------------------
      // Departure numbers and readiness
      // -----------------------------------------------------------------------
      wire [3:0] match;
      for (lane = 0; lane < 4; lane = lane + 1) begin : g_match
        assign match[lane] = head_valid[queue*4+lane] &&
            (head_entry[queue*4+lane][DESC_W+:SEQ_W] == depart[queue]);
      end

      a_depart_model :
      assert property (@(posedge clk) !live || (depart[queue] == depart_model[queue*SEQ_W+:SEQ_W]));

      a_departure_once :
      assert property (@(posedge clk) !live || ((match & (match - 1'b1)) == '0));

      a_ready_selects_head :
      assert property (@(posedge clk) !live || !q_ready[queue] || match[select[queue]]);
    end

    // -------------------------------------------------------------------------
    // Sub-queues
    // -------------------------------------------------------------------------
    for (queue = 0; queue < NUM_SUBQ; queue = queue + 1) begin : g_subq
      wire [SEQ_W-1:0] head_seq = head_entry[queue][DESC_W+:SEQ_W];
      wire [SEQ_W-1:0] head_offset = head_seq - depart_model[(queue/4)*SEQ_W+:SEQ_W];

      a_empty_at_tail :
      assert property (@(posedge clk) !live || (empty[queue] == (head_desc[queue] == tail[queue])));

      a_head_not_empty :
      assert property (@(posedge clk) !live || !head_valid[queue] || !empty[queue]);

      a_head_held :
      assert property (@(posedge clk) !live || !head_valid[queue] ||
                       ((head_offset < WINDOW) && head_held[queue]));
    end

    // -------------------------------------------------------------------------
    // Refills
    // -------------------------------------------------------------------------
    for (lane = 0; lane < L; lane = lane + 1) begin : g_refill
      wire [SUBQ_W-1:0] subq = removal_subq_reg[lane*SUBQ_W+:SUBQ_W];

      a_refill_pending :
      assert property (@(posedge clk) !live || !removal_valid_reg[lane] || !head_valid[subq]);

      a_refill_address :
      assert property (@(posedge clk) !live || !removal_valid_reg[lane] ||
                       (removal_next_reg[lane*DESC_W+:DESC_W] == head_desc[subq]));
    end

    // -------------------------------------------------------------------------
    // Free descriptor lists
    // -------------------------------------------------------------------------
    for (bank = 0; bank < POOLS; bank = bank + 1) begin : g_list
      wire [DESC_W-1:0] wr_pos = list_wr_pos[bank*DESC_W+:DESC_W];
      wire [DESC_W-1:0] rd_pos = list_rd_pos[bank*DESC_W+:DESC_W];
      wire [DESC_W:0] count = list_count[bank*(DESC_W+1)+:DESC_W+1];
      wire [DESC_W:0] free_count = list_free_count[bank*(DESC_W+1)+:DESC_W+1];
      wire [2:0] prefetch_count = list_prefetch_count[bank*3+:3];
      wire [1:0] prefetch_head = list_prefetch_head[bank*2+:2];
      wire [1:0] prefetch_tail = list_prefetch_tail[bank*2+:2];
      wire pending = list_fetch_pending[bank];
      wire [DESC_W:0] claimed = count + {{DESC_W{1'b0}}, pending} +
          {{(DESC_W - 2) {1'b0}}, prefetch_count};

      a_list_positions :
      assert property (@(posedge clk) !live || (wr_pos == rd_pos + count[DESC_W-1:0]));

      a_list_count :
      assert property (@(posedge clk) !live ||
                       (free_count == claimed) &&
                       (free_count <= FREE_DESCS));

      a_prefetch_positions :
      assert property (@(posedge clk) !live || (prefetch_tail == prefetch_head + prefetch_count[1:0]) &&
                       (prefetch_count + pending <= 4));

      a_list_idle_in_sweep :
      assert property (@(posedge clk) !live || list_init_done[bank] ||
                       ((rd_pos == '0) && (count == FREE_DESCS) && !pending && (prefetch_count == '0)));
    end
  endgenerate

endmodule

bind ick_queue_manager ick_queue_manager_checker #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_CLASSES  (NUM_CLASSES),
    .NUM_CELLS    (NUM_CELLS),
    .MAX_PKT_CELLS(MAX_PKT_CELLS),
    .DESC_PER_POOL(DESC_PER_POOL)
) u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .init_done          (init_done),
    .app_valid          (app_valid),
    .app_ready          (app_ready),
    .app_queue          (app_queue),
    .app_lane           (app_lane),
    .app_seq            (app_seq),
    .lnk_wr_valid       (lnk_wr_valid),
    .lnk_wr_bank        ({lnk_wr_addr[CELL_W+:BANK_W], lnk_wr_addr[0+:BANK_W]}),
    .lnk_rd_en          (lnk_rd_en),
    .lnk_rd_bank        ({
      lnk_rd_addr[3*CELL_W+:BANK_W],
      lnk_rd_addr[2*CELL_W+:BANK_W],
      lnk_rd_addr[CELL_W+:BANK_W],
      lnk_rd_addr[0+:BANK_W]
    }),
    .q_ready            (q_ready),
    .rm_valid           (rm_valid),
    .rm_queue           (rm_queue),
    .append_valid_reg   (append_valid_reg),
    .append_subq_reg    (append_subq_reg),
    .removal_valid_reg  (removal_valid_reg),
    .removal_subq_reg   (removal_subq_reg),
    .removal_next_reg   (removal_next_reg),
    .pool_pop           (pool_pop),
    .pool_avail         (pool_avail),
    .head_valid         (u_heads.head_valid_reg),
    .empty              (u_heads.empty_reg),
    .tail               (u_heads.tail_reg),
    .head_desc          (u_heads.head_desc_reg),
    .head_entry         (u_heads.head_entry_reg),
    .depart             (u_heads.depart_reg),
    .select             (u_heads.select_reg),
    .list_init_done     (pool_init_done),
    .list_wr_pos        ({g_pool[1].u_free_list.wr_pos_reg, g_pool[0].u_free_list.wr_pos_reg}),
    .list_rd_pos        ({g_pool[1].u_free_list.rd_pos_reg, g_pool[0].u_free_list.rd_pos_reg}),
    .list_count         ({g_pool[1].u_free_list.list_count_reg, g_pool[0].u_free_list.list_count_reg}),
    .list_free_count    ({g_pool[1].u_free_list.free_count_reg, g_pool[0].u_free_list.free_count_reg}),
    .list_fetch_pending ({
      g_pool[1].u_free_list.fetch_pending_reg, g_pool[0].u_free_list.fetch_pending_reg
    }),
    .list_prefetch_head ({
      g_pool[1].u_free_list.prefetch_head_reg, g_pool[0].u_free_list.prefetch_head_reg
    }),
    .list_prefetch_tail ({
      g_pool[1].u_free_list.prefetch_tail_reg, g_pool[0].u_free_list.prefetch_tail_reg
    }),
    .list_prefetch_count({
      g_pool[1].u_free_list.prefetch_count_reg, g_pool[0].u_free_list.prefetch_count_reg
    })
);
