// =============================================================================
// ick_fab_reorder.v : per-source reorder windows and receive lanes
// =============================================================================
`include "ick_fab_defs.vh"

module ick_fab_reorder #(
    `include "ick_fab_params.vh"
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire [                        TIME_W-1:0] cfg_loss_timeout,
    input  wire [                `ICK_FAB_LANES-1:0] arrival_valid,
    output wire                                      arrival_ready,
    input  wire [         `ICK_FAB_LANES*NODE_W-1:0] arrival_src,
    input  wire [        `ICK_FAB_LANES*COUNT_W-1:0] arrival_seq,
    input  wire [                `ICK_FAB_LANES-1:0] arrival_eop,
    input  wire [         `ICK_FAB_LANES*DATA_W-1:0] arrival_data,
    input  wire [                     NUM_NODES-1:0] rx_flow_up,
    input  wire                                      flush_valid,
    input  wire [                        NODE_W-1:0] flush_src,
    input  wire                                      sent_valid,
    input  wire [                        NODE_W-1:0] sent_src,
    input  wire [                       COUNT_W-1:0] sent_count,
    output wire [                `ICK_FAB_LANES-1:0] m_rx_valid,
    input  wire [                `ICK_FAB_LANES-1:0] m_rx_ready,
    output wire [         `ICK_FAB_LANES*NODE_W-1:0] m_rx_src,
    output wire [                `ICK_FAB_LANES-1:0] m_rx_eop,
    output wire [         `ICK_FAB_LANES*DATA_W-1:0] m_rx_data,
    output wire [                `ICK_FAB_LANES-1:0] free_valid,
    output wire [         `ICK_FAB_LANES*NODE_W-1:0] free_src,
    output wire [                `ICK_FAB_LANES-1:0] release_valid,
    output wire [         `ICK_FAB_LANES*NODE_W-1:0] release_src,
    output wire                                      skip_valid,
    output wire [                        NODE_W-1:0] skip_src,
    output wire [                `ICK_FAB_LANES-1:0] drop_valid,
    output wire [         `ICK_FAB_LANES*NODE_W-1:0] drop_src,
    output wire [`ICK_FAB_LANES*`ICK_FAB_DROP_W-1:0] drop_cause,
    output wire                                      flushed_valid,
    output wire [                        NODE_W-1:0] flushed_src,
    output wire [                         OCC_W-1:0] flushed_cells,
    output wire [                       COUNT_W-1:0] flushed_expected
);

  localparam L = `ICK_FAB_LANES;
  localparam BANKS = `ICK_FAB_BANKS;
  localparam BANK_W = `ICK_FAB_BANK_W;
  localparam DROP_W = `ICK_FAB_DROP_W;
  localparam SEQ_W = COUNT_W;
  localparam ROW_W = NODE_W + WINDOW_W - BANK_W;
  localparam ENTRY_W = DATA_W + 1;
  localparam [31:0] WINDOW_FULL = WINDOW;
  localparam [SEQ_W-1:0] WINDOW_SEQ = WINDOW_FULL[SEQ_W-1:0];
  localparam STASH_DEPTH = 8;
  localparam STASH_COUNT_W = 4;
  localparam STASH_LIMIT = STASH_DEPTH - 2;
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = 3;
  localparam [SEQ_W-1:0] HALF = 1 << (SEQ_W - 1);

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // a is newer than b when a - b is 1 to 2^15
  function automatic newer;
    input [SEQ_W-1:0] a;
    input [SEQ_W-1:0] b;
    reg [SEQ_W-1:0] delta;
    begin
      delta = a - b;
      newer = (delta != {SEQ_W{1'b0}}) && (delta <= HALF);
    end
  endfunction

  // First request at or after the pointer, wrapping round
  function automatic [NODE_W:0] first_from;
    input [NUM_NODES-1:0] request;
    input [NODE_W-1:0] pointer;
    reg [NUM_NODES-1:0] upper;
    integer index;
    begin
      upper = request & ({NUM_NODES{1'b1}} << pointer);
      first_from = {(NODE_W + 1) {1'b0}};
      for (index = NUM_NODES - 1; index >= 0; index = index - 1) begin
        if (request[index]) first_from = {1'b1, index[NODE_W-1:0]};
      end
      for (index = NUM_NODES - 1; index >= 0; index = index - 1) begin
        if (upper[index]) first_from = {1'b1, index[NODE_W-1:0]};
      end
    end
  endfunction

  // The bank bits of the slot are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [ROW_W-1:0] row_of;
    input [NODE_W-1:0] source;
    input [WINDOW_W-1:0] slot;
    reg [NODE_W+WINDOW_W-1:0] full;
    begin
      full   = {source, slot} >> BANK_W;
      row_of = full[ROW_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Registered inputs and state
  // ===========================================================================
  reg                        flush_reg_valid;
  reg [          NODE_W-1:0] flush_reg_src;
  reg                        sent_reg_valid;
  reg [          NODE_W-1:0] sent_reg_src;
  reg [           SEQ_W-1:0] sent_reg_count;

  reg [ NUM_NODES*SEQ_W-1:0] expected_reg;
  reg [NUM_NODES*WINDOW-1:0] occ_reg;
  reg [ NUM_NODES*OCC_W-1:0] stored_reg;
  reg [ NUM_NODES*SEQ_W-1:0] known_reg;
  reg [       NUM_NODES-1:0] armed_reg;
  reg [NUM_NODES*TIME_W-1:0] arm_time_reg;
  reg [ NUM_NODES*SEQ_W-1:0] mark_reg;
  reg [       NUM_NODES-1:0] expired_reg;
  reg [     NUM_NODES*4-1:0] head_reg;
  reg [          TIME_W-1:0] now_reg;

  reg [               L-1:0] pick_reg_valid;
  reg [        L*NODE_W-1:0] pick_reg_src;
  reg [         L*SEQ_W-1:0] pick_reg_seq;
  reg [          NODE_W-1:0] pick_ptr_reg;
  reg [               L-1:0] read_reg_valid;
  reg [        L*BANK_W-1:0] read_reg_bank;
  reg [        L*NODE_W-1:0] read_reg_src;

  reg                        skip_cand_reg_valid;
  reg [          NODE_W-1:0] skip_cand_reg_src;
  reg [          NODE_W-1:0] skip_ptr_reg;

  reg                        arrival_ready_reg;
  reg [               L-1:0] drop_valid_reg;
  reg [        L*NODE_W-1:0] drop_src_reg;
  reg [        L*DROP_W-1:0] drop_cause_reg;
  reg                        skip_valid_reg;
  reg [          NODE_W-1:0] skip_src_reg;
  reg                        flushed_valid_reg;
  reg [          NODE_W-1:0] flushed_src_reg;
  reg [           OCC_W-1:0] flushed_cells_reg;
  reg [           SEQ_W-1:0] flushed_expected_reg;
  reg [               L-1:0] release_valid_reg;
  reg [        L*NODE_W-1:0] release_src_reg;

  assign arrival_ready    = arrival_ready_reg;
  assign drop_valid       = drop_valid_reg;
  assign drop_src         = drop_src_reg;
  assign drop_cause       = drop_cause_reg;
  assign skip_valid       = skip_valid_reg;
  assign skip_src         = skip_src_reg;
  assign flushed_valid    = flushed_valid_reg;
  assign flushed_src      = flushed_src_reg;
  assign flushed_cells    = flushed_cells_reg;
  assign flushed_expected = flushed_expected_reg;
  assign release_valid    = release_valid_reg;
  assign release_src      = release_src_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_reg_valid <= 1'b0;
      sent_reg_valid  <= 1'b0;
    end else begin
      flush_reg_valid <= flush_valid;
      sent_reg_valid  <= sent_valid;
    end
  end

  always @(posedge clk) begin
    flush_reg_src  <= flush_src;
    sent_reg_src   <= sent_src;
    sent_reg_count <= sent_count;
  end

  // ===========================================================================
  // Stage A: classification
  // ===========================================================================
  reg     [       L-1:0] take;
  reg     [       L-1:0] store;
  reg     [       L-1:0] drop;
  reg     [L*DROP_W-1:0] cause;
  reg     [ L*SEQ_W-1:0] lane_delta;
  reg     [       L-1:0] lane_held;
  reg     [   SEQ_W-1:0] lane_seq   [0:L-1];
  reg     [  NODE_W-1:0] lane_src   [0:L-1];
  integer                a_lane;
  integer                n_lane;

  always @(*) begin
    for (n_lane = 0; n_lane < L; n_lane = n_lane + 1) begin
      lane_src[n_lane] = arrival_src[n_lane*NODE_W+:NODE_W];
      lane_seq[n_lane] = arrival_seq[n_lane*SEQ_W+:SEQ_W];
    end
  end

  always @(*) begin
    for (a_lane = 0; a_lane < L; a_lane = a_lane + 1) begin
      lane_delta[a_lane*SEQ_W+:SEQ_W] = lane_seq[a_lane] - expected_reg[lane_src[a_lane]*SEQ_W+:SEQ_W];
      take[a_lane] = arrival_valid[a_lane] && arrival_ready_reg;
      lane_held[a_lane] = occ_reg[{lane_src[a_lane], lane_seq[a_lane][WINDOW_W-1:0]}]
                          && !(flush_reg_valid && (flush_reg_src == lane_src[a_lane]));

      // Lane 1 sees the store of lane 0 in the same slot
      if ((a_lane == 1) && store[0] && (lane_src[1] == lane_src[0])
          && (lane_seq[1][WINDOW_W-1:0] == lane_seq[0][WINDOW_W-1:0])) begin
        lane_held[a_lane] = 1'b1;
      end

      store[a_lane] = 1'b0;
      drop[a_lane] = take[a_lane];
      cause[a_lane*DROP_W+:DROP_W] = `ICK_FAB_DROP_WINDOW;
      if (!rx_flow_up[lane_src[a_lane]]) begin
        cause[a_lane*DROP_W+:DROP_W] = `ICK_FAB_DROP_FLOW_DOWN;
      end else if (lane_delta[a_lane*SEQ_W+:SEQ_W] < WINDOW_SEQ) begin
        if (lane_held[a_lane]) begin
          cause[a_lane*DROP_W+:DROP_W] = `ICK_FAB_DROP_DUPLICATE;
        end else begin
          store[a_lane] = take[a_lane];
          drop[a_lane]  = 1'b0;
        end
      end else if (lane_delta[a_lane*SEQ_W+SEQ_W-1]) begin
        cause[a_lane*DROP_W+:DROP_W] = `ICK_FAB_DROP_STALE;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_valid_reg <= {L{1'b0}};
    end else begin
      drop_valid_reg <= drop;
    end
  end

  always @(posedge clk) begin
    drop_src_reg   <= arrival_src;
    drop_cause_reg <= cause;
  end

  // ===========================================================================
  // Stage K: skip of the candidate
  // ===========================================================================
  wire    [NODE_W-1:0] skip_cand = skip_cand_reg_src;
  wire    [ SEQ_W-1:0] skip_expected = expected_reg[skip_cand*SEQ_W+:SEQ_W];
  wire                 skip_head_held = occ_reg[{skip_cand, skip_expected[WINDOW_W-1:0]}];
  reg                  skip_head_arrives;
  wire                 skip_go;

  integer              k_lane;

  always @(*) begin
    skip_head_arrives = 1'b0;
    for (k_lane = 0; k_lane < L; k_lane = k_lane + 1) begin
      if (take[k_lane] && (lane_src[k_lane] == skip_cand) && (lane_seq[k_lane] == skip_expected)) begin
        skip_head_arrives = 1'b1;
      end
    end
  end

  assign skip_go = skip_cand_reg_valid && armed_reg[skip_cand] && expired_reg[skip_cand]
                   && !(flush_reg_valid && (flush_reg_src == skip_cand))
                   && newer(
      mark_reg[skip_cand*SEQ_W+:SEQ_W], skip_expected
  ) && !skip_head_held && !skip_head_arrives;

  always @(posedge clk) begin
    if (!rst_n) begin
      skip_valid_reg <= 1'b0;
    end else begin
      skip_valid_reg <= skip_go;
    end
  end

  always @(posedge clk) begin
    skip_src_reg <= skip_cand;
  end

  // ===========================================================================
  // Stage H: head bits
  // ===========================================================================
  reg [NUM_NODES*4-1:0] head_now;
  reg [   2*WINDOW-1:0] head_window;
  integer h_source;

  // The map turned to the head, four bits read: no search of the map
  always @(*) begin
    for (h_source = 0; h_source < NUM_NODES; h_source = h_source + 1) begin
      head_window = {2{occ_reg[h_source*WINDOW+:WINDOW]}};
      head_window = head_window >> expected_reg[h_source*SEQ_W+:WINDOW_W];
      head_now[h_source*4+:4] = head_window[3:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= {(NUM_NODES * 4) {1'b0}};
    end else begin
      head_reg <= head_now;
    end
  end

  // ===========================================================================
  // Stage P: release choice
  // ===========================================================================
  reg     [  NUM_NODES-1:0] flush_hit;
  reg     [  NUM_NODES-1:0] head_ready;
  reg     [  NUM_NODES-1:0] next_ready;
  reg     [  NUM_NODES-1:0] second_ok;
  reg     [            1:0] shift;
  reg     [            4:0] head_bits;
  wire    [OUT_COUNT_W-1:0] out_count;
  wire                      out_room;
  wire    [       NODE_W:0] first_pick;
  wire    [       NODE_W:0] second_pick;
  wire                      pick1 = first_pick[NODE_W];
  wire    [     NODE_W-1:0] src1 = first_pick[NODE_W-1:0];
  wire                      pair1 = pick1 && next_ready[src1];
  wire                      pick2 = pick1 && !pair1 && second_pick[NODE_W];
  wire    [     NODE_W-1:0] src2 = second_pick[NODE_W-1:0];
  wire    [      SEQ_W-1:0] expected1 = expected_reg[src1*SEQ_W+:SEQ_W];
  wire    [      SEQ_W-1:0] expected2 = expected_reg[src2*SEQ_W+:SEQ_W];
  integer                   p_source;
  integer                   f_source;
  integer                   s_source;

  always @(*) begin
    for (f_source = 0; f_source < NUM_NODES; f_source = f_source + 1) begin
      flush_hit[f_source] = flush_reg_valid && (flush_reg_src == f_source[NODE_W-1:0]);
    end
  end

  // The head bits are a cycle old, so the releases, skip and flush of the
  // cycle before are taken out of them. Stores of that cycle are not seen
  // yet, which only delays a release.
  always @(*) begin
    for (p_source = 0; p_source < NUM_NODES; p_source = p_source + 1) begin
      shift = 2'd0;
      if (pick_reg_valid[0] && (pick_reg_src[0+:NODE_W] == p_source[NODE_W-1:0]))
        shift = shift + 2'd1;
      if (pick_reg_valid[1] && (pick_reg_src[NODE_W+:NODE_W] == p_source[NODE_W-1:0]))
        shift = shift + 2'd1;
      if (skip_valid_reg && (skip_src_reg == p_source[NODE_W-1:0])) shift = shift + 2'd1;
      head_bits = {1'b0, head_reg[p_source*4+:4]};
      head_ready[p_source] = head_bits[{1'b0, shift}] && out_room && !flush_hit[p_source]
                             && !(flushed_valid_reg && (flushed_src_reg == p_source[NODE_W-1:0]));
      next_ready[p_source] = head_bits[{1'b0, shift}+3'd1];
    end
  end

  assign out_room = (out_count + {{(OUT_COUNT_W - 1) {1'b0}}, pick_reg_valid[0]}
                     + {{(OUT_COUNT_W - 1) {1'b0}}, read_reg_valid[0]}) < OUT_DEPTH;

  assign first_pick = first_from(head_ready, pick_ptr_reg);

  // A second source only from another bank
  always @(*) begin
    for (s_source = 0; s_source < NUM_NODES; s_source = s_source + 1) begin
      second_ok[s_source] = head_ready[s_source] && (s_source[NODE_W-1:0] != src1)
                            && (expected_reg[s_source*SEQ_W+:BANK_W] != expected1[BANK_W-1:0]);
    end
  end

  assign second_pick = first_from(second_ok, src1 + 1'b1);

  wire [       L-1:0] pick_valid_next = {pair1 || pick2, pick1};
  wire [L*NODE_W-1:0] pick_src_next = {pair1 ? src1 : src2, src1};
  wire [ L*SEQ_W-1:0] pick_seq_next = {pair1 ? (expected1 + 1'b1) : expected2, expected1};

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_reg_valid <= {L{1'b0}};
      pick_ptr_reg   <= {NODE_W{1'b0}};
    end else begin
      pick_reg_valid <= pick_valid_next;
      if (pick2) begin
        pick_ptr_reg <= src2 + 1'b1;
      end else if (pick1) begin
        pick_ptr_reg <= src1 + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    pick_reg_src <= pick_src_next;
    pick_reg_seq <= pick_seq_next;
  end

  // ===========================================================================
  // Window state update
  // ===========================================================================
  reg     [NUM_NODES*SEQ_W-1:0] expected_next;
  reg     [NUM_NODES*OCC_W-1:0] stored_next;
  reg     [         WINDOW-1:0] occ_next      [0:NUM_NODES-1];
  reg     [                1:0] released;
  reg     [                1:0] stores_here;
  reg     [         WINDOW-1:0] clear_bits;
  reg     [         WINDOW-1:0] set_bits;
  integer                       u_source;
  integer                       w_source;

  always @(*) begin
    expected_next = expected_reg;
    if (pick1) expected_next[src1*SEQ_W+:SEQ_W] = expected1 + (pair1 ? 16'd2 : 16'd1);
    if (pick2) expected_next[src2*SEQ_W+:SEQ_W] = expected2 + 1'b1;
    if (skip_go) expected_next[skip_cand*SEQ_W+:SEQ_W] = skip_expected + 1'b1;
  end

  // The flush and the releases clear, the stores set
  always @(*) begin
    for (u_source = 0; u_source < NUM_NODES; u_source = u_source + 1) begin
      released   = 2'd0;
      clear_bits = {WINDOW{flush_hit[u_source]}};
      if (pick1 && (src1 == u_source[NODE_W-1:0])) begin
        released = pair1 ? 2'd2 : 2'd1;
        clear_bits[expected1[WINDOW_W-1:0]] = 1'b1;
        if (pair1) clear_bits[expected1[WINDOW_W-1:0]+1'b1] = 1'b1;
      end
      if (pick2 && (src2 == u_source[NODE_W-1:0])) begin
        released = 2'd1;
        clear_bits[expected2[WINDOW_W-1:0]] = 1'b1;
      end

      stores_here = 2'd0;
      set_bits = {WINDOW{1'b0}};
      if (store[0] && (lane_src[0] == u_source[NODE_W-1:0])) begin
        stores_here = stores_here + 2'd1;
        set_bits[lane_seq[0][WINDOW_W-1:0]] = 1'b1;
      end
      if (store[1] && (lane_src[1] == u_source[NODE_W-1:0])) begin
        stores_here = stores_here + 2'd1;
        set_bits[lane_seq[1][WINDOW_W-1:0]] = 1'b1;
      end

      occ_next[u_source] = (occ_reg[u_source*WINDOW+:WINDOW] & ~clear_bits) | set_bits;
      stored_next[u_source*OCC_W+:OCC_W] =
          (flush_hit[u_source] ? {OCC_W{1'b0}} : stored_reg[u_source*OCC_W+:OCC_W] - {{(OCC_W - 2) {1'b0}}, released})
          + {{(OCC_W - 2) {1'b0}}, stores_here};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      expected_reg <= {(NUM_NODES * SEQ_W) {1'b0}};
      occ_reg      <= {(NUM_NODES * WINDOW) {1'b0}};
      stored_reg   <= {(NUM_NODES * OCC_W) {1'b0}};
    end else begin
      expected_reg <= expected_next;
      stored_reg   <= stored_next;
      for (w_source = 0; w_source < NUM_NODES; w_source = w_source + 1) begin
        occ_reg[w_source*WINDOW+:WINDOW] <= occ_next[w_source];
      end
    end
  end

  // ===========================================================================
  // Known-sent boundary
  // ===========================================================================
  // The candidates are compared once centrally. Each source then takes the
  // newest candidate of its own that is newer than its base.
  reg     [ SEQ_W-1:0] cand_value      [0:2];
  reg     [       2:0] cand_valid;
  reg     [NODE_W-1:0] cand_src        [0:2];
  reg     [       2:0] cand_newer_base;
  reg     [ SEQ_W-1:0] cand_base;
  reg     [       2:0] cand_win;
  integer              cand;
  integer              rival;

  always @(*) begin
    for (cand = 0; cand < L; cand = cand + 1) begin
      cand_value[cand] = lane_seq[cand] + 1'b1;
      cand_valid[cand] = store[cand];
      cand_src[cand]   = lane_src[cand];
    end
    cand_value[2] = sent_reg_count;
    cand_valid[2] = sent_reg_valid;
    cand_src[2]   = sent_reg_src;
    for (cand = 0; cand < 3; cand = cand + 1) begin
      cand_base = flush_hit[cand_src[cand]] ? expected_reg[cand_src[cand]*SEQ_W+:SEQ_W]
                                            : known_reg[cand_src[cand]*SEQ_W+:SEQ_W];
      cand_newer_base[cand] = cand_valid[cand] && newer(cand_value[cand], cand_base);
    end
    for (cand = 0; cand < 3; cand = cand + 1) begin
      cand_win[cand] = cand_newer_base[cand];
      for (rival = 0; rival < 3; rival = rival + 1) begin
        if ((rival != cand) && cand_newer_base[rival] && (cand_src[rival] == cand_src[cand])
            && (newer(
                cand_value[rival], cand_value[cand]
            ) || ((rival < cand) && (cand_value[rival] == cand_value[cand])))) begin
          cand_win[cand] = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Stage T: loss timer
  // ===========================================================================
  reg     [      NUM_NODES-1:0] want_skip;
  reg     [      NUM_NODES-1:0] mark_ahead;
  reg     [      NUM_NODES-1:0] known_ahead;
  reg     [      NUM_NODES-1:0] timed_out;
  reg     [NUM_NODES*SEQ_W-1:0] known_next;
  wire    [           NODE_W:0] skip_pick = first_from(want_skip, skip_ptr_reg);
  reg     [         TIME_W-1:0] waited;
  integer                       t_source;
  integer                       n_source;
  integer                       m_source;
  integer                       k_cand;

  always @(*) begin
    for (t_source = 0; t_source < NUM_NODES; t_source = t_source + 1) begin
      mark_ahead[t_source] =
          newer(mark_reg[t_source*SEQ_W+:SEQ_W], expected_reg[t_source*SEQ_W+:SEQ_W]);
      known_ahead[t_source] =
          newer(known_reg[t_source*SEQ_W+:SEQ_W], expected_reg[t_source*SEQ_W+:SEQ_W]);
      waited = now_reg - arm_time_reg[t_source*TIME_W+:TIME_W];
      timed_out[t_source] = (waited >= cfg_loss_timeout);
      want_skip[t_source]   = armed_reg[t_source] && expired_reg[t_source] && mark_ahead[t_source]
                              && !head_now[t_source*4] && !flush_hit[t_source];
    end
  end

  always @(*) begin
    for (n_source = 0; n_source < NUM_NODES; n_source = n_source + 1) begin
      known_next[n_source*SEQ_W+:SEQ_W] = flush_hit[n_source] ? expected_reg[n_source*SEQ_W+:SEQ_W]
                                                             : known_reg[n_source*SEQ_W+:SEQ_W];
      for (k_cand = 0; k_cand < 3; k_cand = k_cand + 1) begin
        if (cand_win[k_cand] && (cand_src[k_cand] == n_source[NODE_W-1:0])) begin
          known_next[n_source*SEQ_W+:SEQ_W] = cand_value[k_cand];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg             <= {TIME_W{1'b0}};
      known_reg           <= {(NUM_NODES * SEQ_W) {1'b0}};
      armed_reg           <= {NUM_NODES{1'b0}};
      expired_reg         <= {NUM_NODES{1'b0}};
      arm_time_reg        <= {(NUM_NODES * TIME_W) {1'b0}};
      mark_reg            <= {(NUM_NODES * SEQ_W) {1'b0}};
      skip_cand_reg_valid <= 1'b0;
      skip_cand_reg_src   <= {NODE_W{1'b0}};
      skip_ptr_reg        <= {NODE_W{1'b0}};
    end else begin
      now_reg   <= now_reg + 1'b1;
      known_reg <= known_next;

      // Arm again once expected has reached the mark
      for (m_source = 0; m_source < NUM_NODES; m_source = m_source + 1) begin
        if (flush_hit[m_source]) begin
          armed_reg[m_source]   <= 1'b0;
          expired_reg[m_source] <= 1'b0;
        end else if (!armed_reg[m_source] || !mark_ahead[m_source]) begin
          armed_reg[m_source]                   <= known_ahead[m_source];
          arm_time_reg[m_source*TIME_W+:TIME_W] <= now_reg;
          mark_reg[m_source*SEQ_W+:SEQ_W]       <= known_reg[m_source*SEQ_W+:SEQ_W];
          expired_reg[m_source]                 <= 1'b0;
        end else if (timed_out[m_source]) begin
          expired_reg[m_source] <= 1'b1;
        end
      end

      skip_cand_reg_valid <= skip_pick[NODE_W];
      skip_cand_reg_src   <= skip_pick[NODE_W-1:0];
      if (skip_pick[NODE_W]) skip_ptr_reg <= skip_pick[NODE_W-1:0] + 1'b1;
    end
  end

  // ===========================================================================
  // Stage F: flush event
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      flushed_valid_reg <= 1'b0;
    end else begin
      flushed_valid_reg <= flush_reg_valid;
    end
  end

  always @(posedge clk) begin
    flushed_src_reg      <= flush_reg_src;
    flushed_cells_reg    <= stored_reg[flush_reg_src*OCC_W+:OCC_W];
    flushed_expected_reg <= expected_reg[flush_reg_src*SEQ_W+:SEQ_W];
  end

  // A cell leaves its window in the cycle it is chosen, so its free is
  // reported from the pick register. The ACK of a restart takes its base from
  // the flushed head, which no pick or skip of the source can pass in the
  // flush cycle or the one after.
  assign free_valid = pick_reg_valid;
  assign free_src   = pick_reg_src;

  // ===========================================================================
  // Slot RAM banks and stash
  // ===========================================================================
  wire    [BANKS*STASH_COUNT_W-1:0] stash_count_next;
  wire    [              BANKS-1:0] bank_fwd_hit;
  wire    [      BANKS*ENTRY_W-1:0] bank_fwd_entry;
  wire    [      BANKS*ENTRY_W-1:0] bank_rd_entry;
  reg     [              BANKS-1:0] bank_rd_en_next;
  reg     [        BANKS*ROW_W-1:0] bank_rd_row_next;
  reg                               ready_next;

  integer                           r_lane;
  integer                           q_lane;

  // The reads of the picks are decoded a stage early and registered in the
  // banks beside the pick registers, so the RAM addresses start at flops.
  always @(*) begin
    bank_rd_en_next  = {BANKS{1'b0}};
    bank_rd_row_next = {(BANKS * ROW_W) {1'b0}};
    for (r_lane = 0; r_lane < L; r_lane = r_lane + 1) begin
      if (pick_valid_next[r_lane]) begin
        bank_rd_en_next[pick_seq_next[r_lane*SEQ_W+:BANK_W]] = 1'b1;
        bank_rd_row_next[pick_seq_next[r_lane*SEQ_W+:BANK_W]*ROW_W+:ROW_W] =
            row_of(pick_src_next[r_lane*NODE_W+:NODE_W], pick_seq_next[r_lane*SEQ_W+:WINDOW_W]);
      end
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [1:0] push;

      assign push[0] = store[0] && (lane_seq[0][BANK_W-1:0] == bank);
      assign push[1] = store[1] && (lane_seq[1][BANK_W-1:0] == bank);

      ick_fab_reorder_bank #(
          .ROW_W      (ROW_W),
          .ENTRY_W    (ENTRY_W),
          .STASH_DEPTH(STASH_DEPTH),
          .COUNT_W    (STASH_COUNT_W)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .push(push),
          .push_row({
            row_of(lane_src[1], lane_seq[1][WINDOW_W-1:0]),
            row_of(lane_src[0], lane_seq[0][WINDOW_W-1:0])
          }),
          .push_entry({
            arrival_data[DATA_W+:DATA_W], arrival_eop[1], arrival_data[0+:DATA_W], arrival_eop[0]
          }),
          .count_next(stash_count_next[bank*STASH_COUNT_W+:STASH_COUNT_W]),
          .rd_en_next(bank_rd_en_next[bank]),
          .rd_row_next(bank_rd_row_next[bank*ROW_W+:ROW_W]),
          .fwd_hit(bank_fwd_hit[bank]),
          .fwd_entry(bank_fwd_entry[bank*ENTRY_W+:ENTRY_W]),
          .rd_entry(bank_rd_entry[bank*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // Ready only when every stash can take two more entries
  integer bank_index;

  always @(*) begin
    ready_next = 1'b1;
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
      if (stash_count_next[bank_index*STASH_COUNT_W+:STASH_COUNT_W] > STASH_LIMIT) begin
        ready_next = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      arrival_ready_reg <= 1'b0;
    end else begin
      arrival_ready_reg <= ready_next;
    end
  end

  // ===========================================================================
  // Stages R and D: read, then data into the output queue
  // ===========================================================================
  reg [       L-1:0] out_push_valid;
  reg [L*NODE_W-1:0] out_push_src;
  reg [       L-1:0] out_push_eop;
  reg [L*DATA_W-1:0] out_push_data;
  reg [ ENTRY_W-1:0] lane_entry;
  reg [  BANK_W-1:0] lane_bank;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_reg_valid <= {L{1'b0}};
    end else begin
      read_reg_valid <= pick_reg_valid;
    end
  end

  always @(posedge clk) begin
    read_reg_src <= pick_reg_src;
    for (q_lane = 0; q_lane < L; q_lane = q_lane + 1) begin
      read_reg_bank[q_lane*BANK_W+:BANK_W] <= pick_reg_seq[q_lane*SEQ_W+:BANK_W];
    end
  end

  integer d_lane;

  always @(*) begin
    for (d_lane = 0; d_lane < L; d_lane = d_lane + 1) begin
      lane_bank = read_reg_bank[d_lane*BANK_W+:BANK_W];
      lane_entry = bank_fwd_hit[lane_bank] ? bank_fwd_entry[lane_bank*ENTRY_W+:ENTRY_W]
                                           : bank_rd_entry[lane_bank*ENTRY_W+:ENTRY_W];
      out_push_valid[d_lane] = read_reg_valid[d_lane];
      out_push_src[d_lane*NODE_W+:NODE_W] = read_reg_src[d_lane*NODE_W+:NODE_W];
      out_push_eop[d_lane] = lane_entry[0];
      out_push_data[d_lane*DATA_W+:DATA_W] = lane_entry[1+:DATA_W];
    end
  end

  // ===========================================================================
  // Stage O: output queue and receive lanes
  // ===========================================================================
  wire [L-1:0] lane_taken;

  ick_fab_reorder_out #(
      .NODE_W   (NODE_W),
      .DATA_W   (DATA_W),
      .OUT_DEPTH(OUT_DEPTH),
      .COUNT_W  (OUT_COUNT_W)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(out_push_valid),
      .push_src  (out_push_src),
      .push_eop  (out_push_eop),
      .push_data (out_push_data),
      .count     (out_count),
      .m_rx_valid(m_rx_valid),
      .m_rx_ready(m_rx_ready),
      .m_rx_src  (m_rx_src),
      .m_rx_eop  (m_rx_eop),
      .m_rx_data (m_rx_data),
      .taken     (lane_taken)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      release_valid_reg <= {L{1'b0}};
    end else begin
      release_valid_reg <= lane_taken;
    end
  end

  always @(posedge clk) begin
    release_src_reg <= m_rx_src;
  end

endmodule
