// =============================================================================
// ick_fab_reorder_checker.sv : bound assertions for the reorder unit
// =============================================================================
`include "ick_fab_defs.vh"

// The unit's checkers share one file, so the module names differ from it
/* verilator lint_off DECLFILENAME */

module ick_fab_reorder_checker #(
    `include "ick_fab_params.vh"
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               arrival_ready,
    input logic [       `ICK_FAB_LANES-1:0]   m_rx_valid,
    input logic [       `ICK_FAB_LANES-1:0]   m_rx_ready,
    input logic [`ICK_FAB_LANES*NODE_W-1:0]   m_rx_src,
    input logic [       `ICK_FAB_LANES-1:0]   m_rx_eop,
    input logic [`ICK_FAB_LANES*DATA_W-1:0]   m_rx_data,
    input logic [       `ICK_FAB_LANES-1:0]   release_valid,
    input logic [       `ICK_FAB_LANES-1:0]   drop_valid,
    input logic [       `ICK_FAB_LANES-1:0]   store,
    input logic [       `ICK_FAB_LANES-1:0]   take,
    input logic [   NUM_NODES*COUNT_W-1:0]    expected_reg,
    input logic [    NUM_NODES*WINDOW-1:0]    occ_reg,
    input logic [     NUM_NODES*OCC_W-1:0]    stored_reg,
    input logic [       `ICK_FAB_LANES-1:0]   pick_reg_valid,
    input logic [`ICK_FAB_LANES*NODE_W-1:0]   pick_reg_src,
    input logic [`ICK_FAB_LANES*COUNT_W-1:0]  pick_reg_seq,
    input logic                               pick1,
    input logic                               pick2,
    input logic                               pair1,
    input logic [              NODE_W-1:0]    src1,
    input logic [              NODE_W-1:0]    src2,
    input logic                               skip_go,
    input logic [              NODE_W-1:0]    skip_cand,
    input logic                               skip_valid,
    input logic [              NODE_W-1:0]    skip_src,
    input logic                               flushed_valid,
    input logic [              NODE_W-1:0]    flushed_src,
    input logic [         NUM_NODES*4-1:0]    head_reg,
    input logic [       `ICK_FAB_LANES-1:0]   read_reg_valid,
    input logic [`ICK_FAB_LANES*`ICK_FAB_BANK_W-1:0] read_reg_bank,
    input logic [                     2:0]    out_count,
    input logic [   NUM_NODES*COUNT_W-1:0]    known_reg,
    input logic [   NUM_NODES*COUNT_W-1:0]    mark_reg,
    input logic [           NUM_NODES-1:0]    armed_reg
);

  // State is random in a run from a random start until the first reset
  // reaches the unit, so the checks wait for it
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam int L = `ICK_FAB_LANES;
  localparam int SEQ_W = COUNT_W;

  // ===========================================================================
  // Receive lanes
  // ===========================================================================
  genvar lane;
  generate
    for (lane = 0; lane < L; lane = lane + 1) begin : g_lane
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          (m_rx_valid[lane] && !m_rx_ready[lane]) |=> m_rx_valid[lane]
          && $stable(m_rx_src[lane*NODE_W+:NODE_W]) && $stable(m_rx_eop[lane])
          && $stable(m_rx_data[lane*DATA_W+:DATA_W]))
      else $error("receive lane %0d dropped or changed a cell before its handshake", lane);

      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          (m_rx_valid[lane] && m_rx_ready[lane]) |=> release_valid[lane])
      else $error("receive lane %0d handshake without a release event", lane);

      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          release_valid[lane] |-> $past(m_rx_valid[lane] && m_rx_ready[lane]))
      else $error("release event on lane %0d without a handshake", lane);

      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          take[lane] |=> (drop_valid[lane] != $past(store[lane])))
      else $error("arrival on lane %0d neither stored nor dropped exactly once", lane);
    end
  endgenerate

  // The consumer takes lane 1 only together with lane 0 or after it
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (m_rx_valid[0] && m_rx_ready[1]) |-> m_rx_ready[0])
  else $error("consumer took lane 1 ahead of lane 0");

  // ===========================================================================
  // Arrivals
  // ===========================================================================
  assert property (@(posedge clk) !rst_n |=> !arrival_ready)
  else $error("arrival_ready high after a reset cycle");

  // ===========================================================================
  // Window
  // ===========================================================================
  // Every source holds exactly as many cells as its map has bits set, which
  // is at most WINDOW, and a release always takes the cell at expected.
  generate
    genvar source;
    for (source = 0; source < NUM_NODES; source = source + 1) begin : g_source
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          stored_reg[source*OCC_W+:OCC_W] == $countones(occ_reg[source*WINDOW+:WINDOW]))
      else $error("source %0d: stored count differs from its map", source);
    end
  endgenerate

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pick1 |-> occ_reg[{src1, expected_reg[src1*SEQ_W+:WINDOW_W]}])
  else $error("release of a head that is not stored");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (pick1 && pair1) |-> occ_reg[{src1, expected_reg[src1*SEQ_W+:WINDOW_W] + 1'b1}])
  else $error("release of a second cell that is not stored");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pick2 |-> occ_reg[{src2, expected_reg[src2*SEQ_W+:WINDOW_W]}] && (src2 != src1))
  else $error("second release not stored or of the first source");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      skip_go |-> !occ_reg[{skip_cand, expected_reg[skip_cand*SEQ_W+:WINDOW_W]}])
  else $error("skip of a stored head");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      skip_go |-> !(pick1 && (src1 == skip_cand)) && !(pick2 && (src2 == skip_cand)))
  else $error("release and skip of one source in one cycle");

  // ===========================================================================
  // Slot RAM reads
  // ===========================================================================
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (pick_reg_valid == 2'b11) |->
      (pick_reg_seq[0+:`ICK_FAB_BANK_W] != pick_reg_seq[SEQ_W+:`ICK_FAB_BANK_W]))
  else $error("two reads of one bank in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (pick_reg_valid == 2'b11 && pick_reg_src[0+:NODE_W] == pick_reg_src[NODE_W+:NODE_W]) |->
      (pick_reg_seq[SEQ_W+:SEQ_W] == pick_reg_seq[0+:SEQ_W] + 1'b1))
  else $error("two releases of one source not consecutive");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pick_reg_valid[1] |-> pick_reg_valid[0])
  else $error("second release without a first");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read_reg_valid[1] |-> read_reg_valid[0])
  else $error("second read without a first");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (read_reg_valid == 2'b11) |->
      (read_reg_bank[0+:`ICK_FAB_BANK_W] != read_reg_bank[`ICK_FAB_BANK_W+:`ICK_FAB_BANK_W]))
  else $error("two reads in flight to one bank");

  // The pairs queued, read and picked fit the output queue
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      int'(out_count) + int'(pick_reg_valid[0]) + int'(read_reg_valid[0]) <= 4)
  else $error("output queue room overcommitted");

  // ===========================================================================
  // Pick register and head bits
  // ===========================================================================
  // A picked cell is one of the last numbers below expected, and the head
  // bits, shifted past the picks and skip of the cycle before as stage P
  // shifts them, show only stored cells unless the source was just flushed.
  generate
    for (lane = 0; lane < L; lane = lane + 1) begin : g_pick
      logic [NODE_W-1:0] picked_src;
      logic [ SEQ_W-1:0] picked_seq;
      logic              paired;

      assign picked_src = pick_reg_src[lane*NODE_W+:NODE_W];
      assign picked_seq = pick_reg_seq[lane*SEQ_W+:SEQ_W];
      assign paired = (lane == 0) && pick_reg_valid[1] && (pick_reg_src[NODE_W+:NODE_W] == picked_src);

      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          pick_reg_valid[lane] |->
          (expected_reg[picked_src*SEQ_W+:SEQ_W] == picked_seq + (paired ? SEQ_W'(2) : SEQ_W'(1))))
      else $error("picked cell on lane %0d is not just below expected", lane);
    end

    for (genvar node = 0; node < NUM_NODES; node = node + 1) begin : g_head
      logic [         2:0] shift;
      logic [         4:0] head_bits;
      logic [WINDOW_W-1:0] head;
      logic [   SEQ_W-1:0] known_lead;
      logic [   SEQ_W-1:0] mark_lag;

      assign known_lead = known_reg[node*SEQ_W+:SEQ_W] - expected_reg[node*SEQ_W+:SEQ_W];
      assign mark_lag = known_reg[node*SEQ_W+:SEQ_W] - mark_reg[node*SEQ_W+:SEQ_W];
      assign shift = 3'(pick_reg_valid[0] && (pick_reg_src[0+:NODE_W] == node))
                     + 3'(pick_reg_valid[1] && (pick_reg_src[NODE_W+:NODE_W] == node))
                     + 3'(skip_valid && (skip_src == node));
      assign head_bits = {1'b0, head_reg[node*4+:4]};
      assign head = expected_reg[node*SEQ_W+:WINDOW_W];

      for (genvar ahead = 0; ahead < 4; ahead = ahead + 1) begin : g_ahead
        logic [WINDOW_W-1:0] slot;

        assign slot = head + WINDOW_W'(ahead);

        assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
            (!(flushed_valid && (flushed_src == node)) && (int'(shift) + ahead <= 3)
             && head_bits[int'(shift)+ahead]) |->
            occ_reg[node*WINDOW+int'(slot)])
        else $error("source %0d: head bit %0d shows a cell that is not stored", node, ahead);
      end

      // The known-sent boundary never falls behind expected, and an armed
      // timer's mark never passes the boundary
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          !known_lead[SEQ_W-1])
      else $error("source %0d: known-sent boundary behind expected", node);

      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          armed_reg[node] |-> !mark_lag[SEQ_W-1])
      else $error("source %0d: loss timer mark ahead of the known-sent boundary", node);
    end
  endgenerate

endmodule

// =============================================================================
// Stash of one bank
// =============================================================================
module ick_fab_reorder_bank_checker #(
    parameter int STASH_DEPTH = 4,
    parameter int COUNT_W     = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic [    COUNT_W-1:0] count_reg,
    input logic [STASH_DEPTH-1:0] valid_reg,
    input logic [            1:0] push
);

  // State is random in a run from a random start until the first reset
  // reaches the unit, so the checks wait for it
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(count_reg) <= STASH_DEPTH)
  else $error("stash overflow");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      int'(count_reg) - int'(count_reg != 0) + $countones(push) <= STASH_DEPTH)
  else $error("push into a full stash");

  // The valid entries are the oldest ones, as many as the count
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (valid_reg & (valid_reg + 1'b1)) == '0 && int'(count_reg) == $countones(valid_reg))
  else $error("stash entries out of step with the count");

endmodule

// =============================================================================
// Output queue
// =============================================================================
module ick_fab_reorder_out_checker #(
    parameter int OUT_DEPTH = 4,
    parameter int COUNT_W   = 3,
    parameter int PTR_W     = 2
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [  COUNT_W-1:0] count_reg,
    input logic [    PTR_W-1:0] wr_ptr_reg,
    input logic [    PTR_W-1:0] rd_ptr_reg,
    input logic [OUT_DEPTH-1:0] second_reg,
    input logic [          1:0] taken_reg
);

  // State is random in a run from a random start until the first reset
  // reaches the unit, so the checks wait for it
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      int'(count_reg) <= OUT_DEPTH && int'(wr_ptr_reg) == (int'(rd_ptr_reg) + int'(count_reg)) % OUT_DEPTH)
  else $error("output queue pointers out of step with the count");

  // Lane 1 is never taken alone, and lane 0 stays taken only beside a second
  // cell that waits
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !taken_reg[1] && (!taken_reg[0] || (count_reg != '0 && second_reg[rd_ptr_reg])))
  else $error("output queue taken flags out of step");

endmodule

bind ick_fab_reorder ick_fab_reorder_checker #(
    .NUM_NODES(NUM_NODES),
    .NUM_LINKS(NUM_LINKS),
    .WINDOW   (WINDOW),
    .DATA_W   (DATA_W)
) u_reorder_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .arrival_ready (arrival_ready),
    .m_rx_valid    (m_rx_valid),
    .m_rx_ready    (m_rx_ready),
    .m_rx_src      (m_rx_src),
    .m_rx_eop      (m_rx_eop),
    .m_rx_data     (m_rx_data),
    .release_valid (release_valid),
    .drop_valid    (drop_valid),
    .store         (store),
    .take          (take),
    .expected_reg  (expected_reg),
    .occ_reg       (occ_reg),
    .stored_reg    (stored_reg),
    .pick_reg_valid(pick_reg_valid),
    .pick_reg_src  (pick_reg_src),
    .pick_reg_seq  (pick_reg_seq),
    .pick1         (pick1),
    .pick2         (pick2),
    .pair1         (pair1),
    .src1          (src1),
    .src2          (src2),
    .skip_go       (skip_go),
    .skip_cand     (skip_cand),
    .skip_valid    (skip_valid_reg),
    .skip_src      (skip_src_reg),
    .flushed_valid (flushed_valid_reg),
    .flushed_src   (flushed_src_reg),
    .head_reg      (head_reg),
    .read_reg_valid(read_reg_valid),
    .read_reg_bank (read_reg_bank),
    .out_count     (out_count),
    .known_reg     (known_reg),
    .mark_reg      (mark_reg),
    .armed_reg     (armed_reg)
);

bind ick_fab_reorder_bank ick_fab_reorder_bank_checker #(
    .STASH_DEPTH(STASH_DEPTH),
    .COUNT_W    (COUNT_W)
) u_bank_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .count_reg(count_reg),
    .valid_reg(valid_reg),
    .push     (push)
);

bind ick_fab_reorder_out ick_fab_reorder_out_checker #(
    .OUT_DEPTH(OUT_DEPTH),
    .COUNT_W  (COUNT_W),
    .PTR_W    (PTR_W)
) u_out_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .count_reg (count_reg),
    .wr_ptr_reg(wr_ptr_reg),
    .rd_ptr_reg(rd_ptr_reg),
    .second_reg(second_reg),
    .taken_reg (taken_reg)
);
