// =============================================================================
// ick_fab_reorder_formal.sv : reorder order and window proof harness
// =============================================================================
`include "ick_fab_defs.vh"

module ick_fab_reorder_formal (
    input wire        clk,
    input wire        rst_n,
    input wire [ 1:0] arrival_valid,
    input wire [ 1:0] arrival_src,
    input wire [ 1:0] arrival_offset_0,
    input wire [ 1:0] arrival_offset_1,
    input wire [ 1:0] arrival_eop,
    input wire [ 1:0] m_rx_ready
);

  // ---------------------------------------------------------------------------
  // Geometry under proof
  // ---------------------------------------------------------------------------
  localparam NUM_NODES = 2;
  localparam WINDOW = 4;
  localparam NODE_W = 1;
  localparam SEQ_W = 16;
  localparam DATA_W = 4;
  localparam OCC_W = 3;
  localparam L = `ICK_FAB_LANES;
  localparam DROP_W = `ICK_FAB_DROP_W;

  // ---------------------------------------------------------------------------
  // Sender model
  // ---------------------------------------------------------------------------
  // Every arrival carries the low bits of its own number as payload. The
  // sender keeps within its credits, freed + WINDOW, where freed counts the
  // lane handshakes. No skip can happen, because the loss timeout is longer
  // than any trace and no sent count is given, and no flush is given.
  reg  [      SEQ_W-1:0] freed_0;
  reg  [      SEQ_W-1:0] freed_1;
  reg  [      SEQ_W-1:0] next_0;
  reg  [      SEQ_W-1:0] next_1;
  reg  [            3:0] held_0;
  reg  [            3:0] held_1;
  reg                    started = 1'b0;

  wire [    L*SEQ_W-1:0] arrival_seq;
  wire [   L*DATA_W-1:0] arrival_data;
  wire [          L-1:0] lane_source = arrival_src;
  wire [      SEQ_W-1:0] seq_0 = (lane_source[0] ? freed_1 : freed_0) + {14'd0, arrival_offset_0};
  wire [      SEQ_W-1:0] seq_1 = (lane_source[1] ? freed_1 : freed_0) + {14'd0, arrival_offset_1};

  assign arrival_seq  = {seq_1, seq_0};
  assign arrival_data = {seq_1[DATA_W-1:0], seq_0[DATA_W-1:0]};

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire                   arrival_ready;
  wire [          L-1:0] m_rx_valid;
  wire [   L*NODE_W-1:0] m_rx_src;
  wire [          L-1:0] m_rx_eop;
  wire [   L*DATA_W-1:0] m_rx_data;
  wire [          L-1:0] release_valid;
  wire [   L*NODE_W-1:0] release_src;
  wire                   skip_valid;
  wire [     NODE_W-1:0] skip_src;
  wire [          L-1:0] drop_valid;
  wire [   L*NODE_W-1:0] drop_src;
  wire [   L*DROP_W-1:0] drop_cause;
  wire                   flushed_valid;
  wire [     NODE_W-1:0] flushed_src;
  wire [      OCC_W-1:0] flushed_cells;

  ick_fab_reorder #(
      .NUM_NODES(NUM_NODES),
      .NUM_LINKS(2),
      .WINDOW   (WINDOW),
      .DATA_W   (DATA_W)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_loss_timeout(16'hffff),
      .arrival_valid   (arrival_valid),
      .arrival_ready   (arrival_ready),
      .arrival_src     (arrival_src),
      .arrival_seq     (arrival_seq),
      .arrival_eop     (arrival_eop),
      .arrival_data    (arrival_data),
      .rx_flow_up      (2'b11),
      .flush_valid     (1'b0),
      .flush_src       (1'b0),
      .sent_valid      (1'b0),
      .sent_src        (1'b0),
      .sent_count      (16'd0),
      .m_rx_valid      (m_rx_valid),
      .m_rx_ready      (m_rx_ready),
      .m_rx_src        (m_rx_src),
      .m_rx_eop        (m_rx_eop),
      .m_rx_data       (m_rx_data),
      .free_valid      (),
      .free_src        (),
      .release_valid   (release_valid),
      .release_src     (release_src),
      .skip_valid      (skip_valid),
      .skip_src        (skip_src),
      .drop_valid      (drop_valid),
      .drop_src        (drop_src),
      .drop_cause      (drop_cause),
      .flushed_valid   (flushed_valid),
      .flushed_src     (flushed_src),
      .flushed_cells   (flushed_cells),
      .flushed_expected()
  );

  // ---------------------------------------------------------------------------
  // Observed deliveries
  // ---------------------------------------------------------------------------
  reg  [L-1:0] taken_reg;
  reg  [L-1:0] taken_src_reg;
  wire [L-1:0] handshake = m_rx_valid & m_rx_ready;
  wire [L-1:0] stored = taken_reg & ~drop_valid;
  wire [SEQ_W-1:0] expect_0 = m_rx_src[0] ? next_1 : next_0;
  wire [SEQ_W-1:0] expect_1 = (handshake[0] && (m_rx_src[1] == m_rx_src[0])) ? expect_0 + 1'b1
                              : (m_rx_src[1] ? next_1 : next_0);

  always @(posedge clk) begin
    taken_reg     <= rst_n ? (arrival_valid & {L{arrival_ready}}) : {L{1'b0}};
    taken_src_reg <= arrival_src;
  end

  always @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      freed_0 <= 16'd0;
      freed_1 <= 16'd0;
      next_0  <= 16'd0;
      next_1  <= 16'd0;
    end else begin
      // Lane handshakes free credits and move the next number on
      if (handshake[0]) begin
        if (m_rx_src[0]) next_1 <= expect_0 + 1'b1;
        else next_0 <= expect_0 + 1'b1;
      end
      if (handshake[1]) begin
        if (m_rx_src[1]) next_1 <= expect_1 + 1'b1;
        else next_0 <= expect_1 + 1'b1;
      end
      freed_0 <= freed_0 + {15'd0, handshake[0] && !m_rx_src[0]} + {15'd0, handshake[1] && !m_rx_src[1]};
      freed_1 <= freed_1 + {15'd0, handshake[0] && m_rx_src[0]} + {15'd0, handshake[1] && m_rx_src[1]};
    end
  end

  // Cells stored and not yet delivered, per source
  always @(posedge clk) begin
    if (!rst_n) begin
      held_0 <= 4'd0;
      held_1 <= 4'd0;
    end else if (started) begin
      held_0 <= held_0 + {3'd0, stored[0] && !taken_src_reg[0]} + {3'd0, stored[1] && !taken_src_reg[1]}
                - {3'd0, handshake[0] && !m_rx_src[0]} - {3'd0, handshake[1] && !m_rx_src[1]};
      held_1 <= held_1 + {3'd0, stored[0] && taken_src_reg[0]} + {3'd0, stored[1] && taken_src_reg[1]}
                - {3'd0, handshake[0] && m_rx_src[0]} - {3'd0, handshake[1] && m_rx_src[1]};
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (!started) assume (!rst_n);
    // The consumer takes lane 1 only with lane 0 or after it
    if (m_rx_valid[0] && m_rx_ready[1]) assume (m_rx_ready[0]);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  reg was_reset_done = 1'b0;

  always @(posedge clk) begin
    was_reset_done <= started && rst_n;
  end

  wire checking = started && rst_n && was_reset_done;

  // Each stored cell leaves once and in sequence order, lane 0 first
  a_order_0 :
  assert property (@(posedge clk) !checking || !handshake[0] || m_rx_data[0+:DATA_W] == expect_0[DATA_W-1:0]);

  a_order_1 :
  assert property (@(posedge clk) !checking || !handshake[1] || m_rx_data[DATA_W+:DATA_W] == expect_1[DATA_W-1:0]);

  // An arrival within the credits always fits the window
  a_window_drop_0 :
  assert property (@(posedge clk)
      !checking || !drop_valid[0] || drop_cause[0+:DROP_W] != `ICK_FAB_DROP_WINDOW);

  a_window_drop_1 :
  assert property (@(posedge clk)
      !checking || !drop_valid[1] || drop_cause[DROP_W+:DROP_W] != `ICK_FAB_DROP_WINDOW);

  // Window invariant: no source holds more than WINDOW cells, and each map
  // agrees with its count
  a_window_held :
  assert property (@(posedge clk) !checking || (held_0 <= WINDOW && held_1 <= WINDOW));

  a_window_count_0 :
  assert property (@(posedge clk)
      !checking || dut.stored_reg[0+:OCC_W] == {2'd0, dut.occ_reg[0]} + {2'd0, dut.occ_reg[1]}
                                            + {2'd0, dut.occ_reg[2]} + {2'd0, dut.occ_reg[3]});

  a_window_count_1 :
  assert property (@(posedge clk)
      !checking || dut.stored_reg[OCC_W+:OCC_W] == {2'd0, dut.occ_reg[4]} + {2'd0, dut.occ_reg[5]}
                                               + {2'd0, dut.occ_reg[6]} + {2'd0, dut.occ_reg[7]});

  a_no_skip :
  assert property (@(posedge clk) !checking || !skip_valid);

  // The traces reach deliveries on both lanes and a dropped repeat
  c_both_lanes :
  cover property (@(posedge clk) checking && handshake == 2'b11);

  c_duplicate :
  cover property (@(posedge clk) checking && drop_valid[0] && drop_cause[0+:DROP_W] == `ICK_FAB_DROP_DUPLICATE);

endmodule
