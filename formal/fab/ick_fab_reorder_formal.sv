// =============================================================================
// ick_fab_reorder_formal.sv : reorder order, skip and window proof harness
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
    input wire [ 1:0] m_rx_ready,
    input wire        flush_request,
    input wire        flush_request_src
);

  // ---------------------------------------------------------------------------
  // Geometry under proof
  // ---------------------------------------------------------------------------
  localparam NUM_NODES = 2;
  localparam WINDOW = 4;
  localparam NODE_W = 1;
  localparam SEQ_W = 16;
  localparam NUMBER_W = 4;
`ifdef REORDER_FLUSH
  localparam DATA_W = NUMBER_W + 1;
`else
  localparam DATA_W = NUMBER_W;
`endif
  localparam OCC_W = 3;
  localparam L = `ICK_FAB_LANES;
  localparam DROP_W = `ICK_FAB_DROP_W;
  localparam GAP_W = 12;
  localparam GAP_POS_W = 5;

  // ---------------------------------------------------------------------------
  // Sender model
  // ---------------------------------------------------------------------------
  // Every arrival carries the low bits of its own number as payload. The
  // sender keeps within its credits, freed + WINDOW, where freed counts the
  // lane handshakes and the skips. The loss timeout is any constant, and no
  // sent count is given. Flushes are given only with REORDER_FLUSH. A flush then restarts the flow of its
  // source: the sender is quiet from the flush until its flushed event, then
  // numbers its cells from the flushed head on, within credits less the old
  // flow's cells still on their way to the lanes. The payload carries the
  // flow's epoch above the number.
  reg  [    2*SEQ_W-1:0] freed;
  reg  [    2*SEQ_W-1:0] next;
  reg  [    2*SEQ_W-1:0] consumed;
  reg  [    2*GAP_W-1:0] gap;
  reg  [    2*GAP_W-1:0] held_map;
  reg  [            3:0] held_0;
  reg  [            3:0] held_1;
  reg  [      SEQ_W-1:0] loss_timeout;
  reg                    started = 1'b0;
  reg  [            1:0] flow_epoch;
  reg  [    2*SEQ_W-1:0] flow_base;
  reg  [            1:0] quiet;

  // Payload of a cell: its flow's epoch, where flushes are given, and the low
  // bits of its number
  function automatic [DATA_W-1:0] payload;
    input epoch;
    input [SEQ_W-1:0] number;
    reg [NUMBER_W:0] full;
    begin
      full    = {epoch, number[NUMBER_W-1:0]};
      payload = full[DATA_W-1:0];
    end
  endfunction

  wire [    L*SEQ_W-1:0] arrival_seq;
  wire [   L*DATA_W-1:0] arrival_data;
  wire [          L-1:0] lane_source = arrival_src;
  wire [      SEQ_W-1:0] seq_0 = freed[lane_source[0]*SEQ_W+:SEQ_W] + {14'd0, arrival_offset_0};
  wire [      SEQ_W-1:0] seq_1 = freed[lane_source[1]*SEQ_W+:SEQ_W] + {14'd0, arrival_offset_1};

  assign arrival_seq  = {seq_1, seq_0};
  assign arrival_data = {payload(flow_epoch[lane_source[1]], seq_1), payload(flow_epoch[lane_source[0]], seq_0)};

  // The timeout holds its first value
  always @(posedge clk) begin
    loss_timeout <= loss_timeout;
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire                   arrival_ready;
  wire [          L-1:0] m_rx_valid;
  wire [   L*NODE_W-1:0] m_rx_src;
  wire [          L-1:0] m_rx_eop;
  wire [   L*DATA_W-1:0] m_rx_data;
  wire [          L-1:0] free_valid;
  wire [   L*NODE_W-1:0] free_src;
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
  wire [      SEQ_W-1:0] flushed_expected;
`ifdef REORDER_FLUSH
  wire                   flush_given = flush_request;
`else
  wire                   flush_given = 1'b0;
`endif

  ick_fab_reorder #(
      .NUM_NODES(NUM_NODES),
      .NUM_LINKS(2),
      .WINDOW   (WINDOW),
      .DATA_W   (DATA_W)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_loss_timeout(loss_timeout),
      .arrival_valid   (arrival_valid),
      .arrival_ready   (arrival_ready),
      .arrival_src     (arrival_src),
      .arrival_seq     (arrival_seq),
      .arrival_eop     (arrival_eop),
      .arrival_data    (arrival_data),
      .rx_flow_up      (2'b11),
      .flush_valid     (flush_given),
      .flush_src       (flush_request_src),
      .sent_valid      (1'b0),
      .sent_src        (1'b0),
      .sent_count      (16'd0),
      .m_rx_valid      (m_rx_valid),
      .m_rx_ready      (m_rx_ready),
      .m_rx_src        (m_rx_src),
      .m_rx_eop        (m_rx_eop),
      .m_rx_data       (m_rx_data),
      .free_valid      (free_valid),
      .free_src        (free_src),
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
      .flushed_expected(flushed_expected)
  );

  // ---------------------------------------------------------------------------
  // Deliveries against the model
  // ---------------------------------------------------------------------------
  // For each source, next is the oldest number neither delivered nor
  // skipped, gap marks the skipped numbers after it, and held_map the stored
  // numbers not yet delivered. A delivery must be the first number from next
  // on that was not skipped, and must be held.
  reg  [        L-1:0] taken_reg;
  reg  [        L-1:0] taken_src_reg;
  reg  [  L*SEQ_W-1:0] taken_seq_reg;
  reg  [        L-1:0] taken_epoch_reg;
  reg  [  2*GAP_W-1:0] held_epoch;
  wire [        L-1:0] handshake = m_rx_valid & m_rx_ready;
  wire [        L-1:0] stored = taken_reg & ~drop_valid;

  // Skipped numbers passed over before a delivery
  function automatic [GAP_POS_W-1:0] passed;
    input [GAP_W-1:0] mask;
    integer bit_index;
    reg     open;
    begin
      passed = {GAP_POS_W{1'b0}};
      open   = 1'b0;
      for (bit_index = 0; bit_index < GAP_W; bit_index = bit_index + 1) begin
        if (!mask[bit_index]) open = 1'b1;
        if (!open) passed = passed + 1'b1;
      end
    end
  endfunction

  wire             source_0 = m_rx_src[0];
  wire             source_1 = m_rx_src[1];
  wire [SEQ_W-1:0] lane_next_0 = next[source_0*SEQ_W+:SEQ_W];
  wire [GAP_W-1:0] lane_gap_0 = gap[source_0*GAP_W+:GAP_W];
  wire [GAP_W-1:0] lane_map_0 = held_map[source_0*GAP_W+:GAP_W];
  wire [GAP_POS_W-1:0] pass_0 = passed(lane_gap_0);
  wire [SEQ_W-1:0] expect_0 = lane_next_0 + {11'd0, pass_0};
  wire [GAP_W-1:0] gap_after_0 = lane_gap_0 >> (pass_0 + 1'b1);
  wire [GAP_W-1:0] map_after_0 = lane_map_0 >> (pass_0 + 1'b1);
  wire             behind_0 = handshake[0] && (source_1 == source_0);
  wire [SEQ_W-1:0] lane_next_1 = behind_0 ? expect_0 + 1'b1 : next[source_1*SEQ_W+:SEQ_W];
  wire [GAP_W-1:0] lane_gap_1 = behind_0 ? gap_after_0 : gap[source_1*GAP_W+:GAP_W];
  wire [GAP_W-1:0] lane_map_1 = behind_0 ? map_after_0 : held_map[source_1*GAP_W+:GAP_W];
  wire [GAP_POS_W-1:0] pass_1 = passed(lane_gap_1);
  wire [SEQ_W-1:0] expect_1 = lane_next_1 + {11'd0, pass_1};
  wire [GAP_W-1:0] gap_after_1 = lane_gap_1 >> (pass_1 + 1'b1);
  wire [GAP_W-1:0] map_after_1 = lane_map_1 >> (pass_1 + 1'b1);

  // Flow epoch of each held number, for the payload
  wire [GAP_W-1:0] lane_epochs_0 = held_epoch[source_0*GAP_W+:GAP_W];
  wire             epoch_0 = lane_epochs_0[pass_0[GAP_POS_W-2:0]];
  wire [GAP_W-1:0] epochs_after_0 = lane_epochs_0 >> (pass_0 + 1'b1);
  wire [GAP_W-1:0] lane_epochs_1 = behind_0 ? epochs_after_0 : held_epoch[source_1*GAP_W+:GAP_W];
  wire             epoch_1 = lane_epochs_1[pass_1[GAP_POS_W-2:0]];
  wire [GAP_W-1:0] epochs_after_1 = lane_epochs_1 >> (pass_1 + 1'b1);

  // A skip event names the number after every free and skip of its source
  wire [SEQ_W-1:0] skip_seq = consumed[skip_src*SEQ_W+:SEQ_W];
  wire [SEQ_W-1:0] skip_offset = skip_seq - next[skip_src*SEQ_W+:SEQ_W];

  always @(posedge clk) begin
    taken_reg     <= rst_n ? (arrival_valid & {L{arrival_ready}}) : {L{1'b0}};
    taken_src_reg <= arrival_src;
    taken_seq_reg <= arrival_seq;
    taken_epoch_reg <= {flow_epoch[lane_source[1]], flow_epoch[lane_source[0]]};
  end

  reg     [SEQ_W-1:0] next_now;
  reg     [GAP_W-1:0] gap_now;
  reg     [GAP_W-1:0] map_now;
  reg     [GAP_W-1:0] epochs_now;
  reg     [SEQ_W-1:0] flushed_place;
  reg     [SEQ_W-1:0] place_now;
  reg     [GAP_POS_W-1:0] lead_now;
  integer             model_source;
  integer             model_lane;

  always @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      freed    <= {(2 * SEQ_W) {1'b0}};
      next     <= {(2 * SEQ_W) {1'b0}};
      consumed <= {(2 * SEQ_W) {1'b0}};
      gap      <= {(2 * GAP_W) {1'b0}};
      held_map <= {(2 * GAP_W) {1'b0}};
      held_epoch <= {(2 * GAP_W) {1'b0}};
      flow_epoch <= 2'b00;
      flow_base <= {(2 * SEQ_W) {1'b0}};
      quiet <= 2'b00;
    end else begin
      for (model_source = 0; model_source < 2; model_source = model_source + 1) begin
        next_now = next[model_source*SEQ_W+:SEQ_W];
        gap_now  = gap[model_source*GAP_W+:GAP_W];
        map_now  = held_map[model_source*GAP_W+:GAP_W];
        epochs_now = held_epoch[model_source*GAP_W+:GAP_W];

        // Deliveries
        if (handshake[0] && (source_0 == model_source)) begin
          next_now = expect_0 + 1'b1;
          gap_now  = gap_after_0;
          map_now  = map_after_0;
          epochs_now = epochs_after_0;
        end
        if (handshake[1] && (source_1 == model_source)) begin
          next_now = expect_1 + 1'b1;
          gap_now  = gap_after_1;
          map_now  = map_after_1;
          epochs_now = epochs_after_1;
        end

        // Skip and stores of the cycle before
        if (skip_valid && (skip_src == model_source)) begin
          place_now = skip_seq - next_now;
          if (place_now < GAP_W) gap_now[place_now[GAP_POS_W-2:0]] = 1'b1;
        end
        for (model_lane = 0; model_lane < L; model_lane = model_lane + 1) begin
          if (stored[model_lane] && (taken_src_reg[model_lane] == model_source)) begin
            place_now = taken_seq_reg[model_lane*SEQ_W+:SEQ_W] - next_now;
            if (place_now < GAP_W) begin
              map_now[place_now[GAP_POS_W-2:0]] = 1'b1;
              epochs_now[place_now[GAP_POS_W-2:0]] = taken_epoch_reg[model_lane];
            end
          end
        end

        // Pass over skipped numbers with nothing older to deliver
        lead_now = passed(gap_now);
        next_now = next_now + {11'd0, lead_now};
        gap_now  = gap_now >> lead_now;
        map_now  = map_now >> lead_now;
        epochs_now = epochs_now >> lead_now;

        // A flushed event drops the stored numbers from the flushed head on
        if (flushed_valid && (flushed_src == model_source)) begin
          flushed_place = flushed_expected - next_now;
          for (model_lane = 0; model_lane < GAP_W; model_lane = model_lane + 1) begin
            if (model_lane >= flushed_place) map_now[model_lane] = 1'b0;
          end
        end

        next[model_source*SEQ_W+:SEQ_W] <= next_now;
        gap[model_source*GAP_W+:GAP_W] <= gap_now;
        held_map[model_source*GAP_W+:GAP_W] <= map_now;
        held_epoch[model_source*GAP_W+:GAP_W] <= epochs_now;

        // Credits come back with lane handshakes and skips
        freed[model_source*SEQ_W+:SEQ_W] <= freed[model_source*SEQ_W+:SEQ_W]
            + {15'd0, handshake[0] && (source_0 == model_source)}
            + {15'd0, handshake[1] && (source_1 == model_source)}
            + {15'd0, skip_valid && (skip_src == model_source)};

        // A restart takes its credits from the flushed head, less the cells
        // still on their way to the lanes, which free theirs when taken
        if (flush_given && (flush_request_src == model_source)) quiet[model_source] <= 1'b1;
        if (flushed_valid && (flushed_src == model_source)) begin
          freed[model_source*SEQ_W+:SEQ_W] <= flushed_expected - {12'd0, model_source ? held_1 : held_0}
                                              + {13'd0, flushed_cells};
          flow_base[model_source*SEQ_W+:SEQ_W] <= flushed_expected;
          flow_epoch[model_source] <= !flow_epoch[model_source];
          quiet[model_source] <= 1'b0;
        end
        consumed[model_source*SEQ_W+:SEQ_W] <= consumed[model_source*SEQ_W+:SEQ_W]
            + {15'd0, free_valid[0] && (free_src[0] == model_source)}
            + {15'd0, free_valid[1] && (free_src[1] == model_source)}
            + {15'd0, skip_valid && (skip_src == model_source)};
      end
    end
  end

  // Cells stored and not yet delivered, per source
  always @(posedge clk) begin
    if (!rst_n) begin
      held_0 <= 4'd0;
      held_1 <= 4'd0;
    end else if (started) begin
      held_0 <= held_0 + {3'd0, stored[0] && !taken_src_reg[0]} + {3'd0, stored[1] && !taken_src_reg[1]}
                - {3'd0, handshake[0] && !m_rx_src[0]} - {3'd0, handshake[1] && !m_rx_src[1]}
                - ((flushed_valid && !flushed_src) ? {1'b0, flushed_cells} : 4'd0);
      held_1 <= held_1 + {3'd0, stored[0] && taken_src_reg[0]} + {3'd0, stored[1] && taken_src_reg[1]}
                - {3'd0, handshake[0] && m_rx_src[0]} - {3'd0, handshake[1] && m_rx_src[1]}
                - ((flushed_valid && flushed_src) ? {1'b0, flushed_cells} : 4'd0);
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
`ifdef REORDER_FLUSH
  wire [SEQ_W-1:0] arrival_seq_age_0 = seq_0 - flow_base[lane_source[0]*SEQ_W+:SEQ_W];
  wire [SEQ_W-1:0] arrival_seq_age_1 = seq_1 - flow_base[lane_source[1]*SEQ_W+:SEQ_W];
`endif

  always @(*) begin
    if (!started) assume (!rst_n);
    // The consumer takes lane 1 only with lane 0 or after it
    if (m_rx_valid[0] && m_rx_ready[1]) assume (m_rx_ready[0]);
    // A restarting sender is quiet until the flushed event, and one restart
    // of a source is made at a time
    if (arrival_valid[0] && (quiet[arrival_src[0]] || (flush_given && flush_request_src == arrival_src[0])))
      assume (0);
    if (arrival_valid[1] && (quiet[arrival_src[1]] || (flush_given && flush_request_src == arrival_src[1])))
      assume (0);
    if (flush_given) assume (started && !quiet[flush_request_src]);
`ifdef REORDER_FLUSH
    // A new flow sends no number below its base
    if (arrival_valid[0] && arrival_seq_age_0[SEQ_W-1]) assume (0);
    if (arrival_valid[1] && arrival_seq_age_1[SEQ_W-1]) assume (0);
`endif
  end

`ifdef REORDER_NO_SKIP
  // Runs without a skip, as with a loss timeout past every trace
  always @(*) begin
    if (started) assume (!skip_valid);
  end

  a_inv_no_gap :
  assert property (@(posedge clk) !started || gap == {(2 * GAP_W) {1'b0}});
`endif

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  reg was_reset_done = 1'b0;

  always @(posedge clk) begin
    was_reset_done <= started && rst_n;
  end

  wire checking = started && rst_n && was_reset_done;

  // Each stored cell leaves once and in sequence order, lane 0 first, and a
  // skipped number is passed over
  a_order_0 :
  assert property (@(posedge clk) !checking || !handshake[0]
      || (m_rx_data[0+:DATA_W] == payload(epoch_0, expect_0) && pass_0 < GAP_W && lane_map_0[pass_0[GAP_POS_W-2:0]]));

  a_order_1 :
  assert property (@(posedge clk) !checking || !handshake[1]
      || (m_rx_data[DATA_W+:DATA_W] == payload(epoch_1, expect_1) && pass_1 < GAP_W && lane_map_1[pass_1[GAP_POS_W-2:0]]));

  // A skip takes a number that is not stored, not delivered and not skipped
  // before, so it is never delivered later
  a_skip_free :
  assert property (@(posedge clk) !checking || !skip_valid
      || (skip_offset < GAP_W && !held_map[skip_src*GAP_W+skip_offset[GAP_POS_W-2:0]]
          && !gap[skip_src*GAP_W+skip_offset[GAP_POS_W-2:0]]));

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

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // These close the proof without a bound. They tie the unit's state to the
  // model: the cells of a source on their way to the lanes carry the numbers
  // from next on that were not skipped, in order, every stored cell lies in
  // its credits and is the newest stash or RAM entry of its slot, and the
  // loss timer's boundary lies between expected and the credits.
  localparam OUT_DEPTH = 4;
  localparam CELL_W = NODE_W + 1 + DATA_W;
  localparam ENTRY_W = DATA_W + 1;
  localparam PLACES = 2 * OUT_DEPTH + 2 * L;

  wire [                 2:0] out_count = dut.u_out.count_reg;
  wire [                 1:0] out_rd = dut.u_out.rd_ptr_reg;
  wire [                 1:0] out_wr = dut.u_out.wr_ptr_reg;
  wire [                 1:0] out_taken = dut.u_out.taken_reg;
  wire [       OUT_DEPTH-1:0] out_second = dut.u_out.second_reg;
  wire [OUT_DEPTH*2*CELL_W-1:0] out_pairs = dut.u_out.pair_reg;
  wire [               L-1:0] pick_valid = dut.pick_reg_valid;
  wire [               L-1:0] read_valid = dut.read_reg_valid;
  wire [         2*SEQ_W-1:0] expected = dut.expected_reg;
  wire [        2*WINDOW-1:0] occ = dut.occ_reg;

  reg  [                 3:0] flight_0;
  reg  [                 3:0] flight_1;

  // Places of the numbers not skipped from next on, per source
  reg  [   5*GAP_POS_W-1:0] open_0;
  reg  [   5*GAP_POS_W-1:0] open_1;
  reg  [         GAP_W-1:0] earlier_0;
  reg  [         GAP_W-1:0] earlier_1;
  reg  [     GAP_POS_W-1:0] opened_0;
  reg  [     GAP_POS_W-1:0] opened_1;
  reg  [     GAP_POS_W-1:0] skipped_0;
  reg  [     GAP_POS_W-1:0] skipped_1;
  integer open_bit;

  // before_s bit i: fewer than flight_s open places lie below place i
  always @(*) begin
    open_0    = {(5 * GAP_POS_W) {1'b1}};
    open_1    = {(5 * GAP_POS_W) {1'b1}};
    opened_0  = {GAP_POS_W{1'b0}};
    opened_1  = {GAP_POS_W{1'b0}};
    skipped_0 = {GAP_POS_W{1'b0}};
    skipped_1 = {GAP_POS_W{1'b0}};
    for (open_bit = 0; open_bit < GAP_W; open_bit = open_bit + 1) begin
      earlier_0[open_bit] = opened_0 < {1'b0, flight_0};
      earlier_1[open_bit] = opened_1 < {1'b0, flight_1};
      if (!gap[open_bit]) begin
        if (opened_0 < 5) open_0[opened_0*GAP_POS_W+:GAP_POS_W] = open_bit[GAP_POS_W-1:0];
        opened_0 = opened_0 + 1'b1;
      end else begin
        skipped_0 = skipped_0 + 1'b1;
      end
      if (!gap[GAP_W+open_bit]) begin
        if (opened_1 < 5) open_1[opened_1*GAP_POS_W+:GAP_POS_W] = open_bit[GAP_POS_W-1:0];
        opened_1 = opened_1 + 1'b1;
      end else begin
        skipped_1 = skipped_1 + 1'b1;
      end
    end
  end

  // Cells on their way to the lanes, oldest first: the output queue from its
  // head, then the read and pick registers
  reg  [          PLACES-1:0] place_valid;
  reg  [          PLACES-1:0] place_src;
  reg  [   PLACES*DATA_W-1:0] place_data;
  reg  [    PLACES*SEQ_W-1:0] place_seq;
  reg  [                 1:0] pair_index;
  reg  [        2*CELL_W-1:0] pair_cells;
  integer pair;
  integer place;

  always @(*) begin
    place_data = {(PLACES * DATA_W) {1'b0}};
    for (pair = 0; pair < OUT_DEPTH; pair = pair + 1) begin
      pair_index = out_rd + pair[1:0];
      pair_cells = out_pairs[pair_index*2*CELL_W+:2*CELL_W];
      place_valid[2*pair] = (pair < out_count) && !((pair == 0) && out_taken[0]);
      place_valid[2*pair+1] = (pair < out_count) && out_second[pair_index] && !((pair == 0) && out_taken[1]);
      place_src[2*pair] = pair_cells[0];
      place_src[2*pair+1] = pair_cells[CELL_W];
      place_data[2*pair*DATA_W+:DATA_W] = pair_cells[NODE_W+1+:DATA_W];
      place_data[(2*pair+1)*DATA_W+:DATA_W] = pair_cells[CELL_W+NODE_W+1+:DATA_W];
    end
    place_valid[2*OUT_DEPTH+:L] = read_valid;
    place_src[2*OUT_DEPTH+:L] = dut.read_reg_src;
    place_valid[2*OUT_DEPTH+L+:L] = pick_valid;
    place_src[2*OUT_DEPTH+L+:L] = dut.pick_reg_src;

    flight_0 = 4'd0;
    flight_1 = 4'd0;
    for (place = 0; place < PLACES; place = place + 1) begin
      place_seq[place*SEQ_W+:SEQ_W] = place_src[place]
          ? next[SEQ_W+:SEQ_W] + {11'd0, open_1[(flight_1 < 5 ? flight_1 : 4'd4)*GAP_POS_W+:GAP_POS_W]}
          : next[0+:SEQ_W] + {11'd0, open_0[(flight_0 < 5 ? flight_0 : 4'd4)*GAP_POS_W+:GAP_POS_W]};
      if (place_valid[place] && place_src[place]) flight_1 = flight_1 + 4'd1;
      if (place_valid[place] && !place_src[place]) flight_0 = flight_0 + 4'd1;
    end
  end

  // Newest entry of each slot: the last matching stash entry, else the RAM
  wire [4*2*ENTRY_W-1:0] slot_entry;
  wire [   4*DATA_W-1:0] read_data;

  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_slot
      wire [          7:0] valid = dut.g_bank[bank].u_bank.valid_reg;
      wire [          7:0] rows = dut.g_bank[bank].u_bank.row_reg;
      wire [8*ENTRY_W-1:0] entries = dut.g_bank[bank].u_bank.entry_reg;
      wire [          3:0] count = dut.g_bank[bank].u_bank.count_reg;
      wire [  ENTRY_W-1:0] ram_0 = dut.g_bank[bank].u_bank.g_part[0].u_ram.g_flops.mem[0];
      wire [  ENTRY_W-1:0] ram_1 = dut.g_bank[bank].u_bank.g_part[0].u_ram.g_flops.mem[1];
      wire [  ENTRY_W-1:0] out_entry = dut.g_bank[bank].u_bank.fwd_hit ? dut.g_bank[bank].u_bank.fwd_entry
                                       : dut.g_bank[bank].u_bank.rd_entry;
      reg  [  ENTRY_W-1:0] newest_0;
      reg  [  ENTRY_W-1:0] newest_1;
      integer probe;

      always @(*) begin
        newest_0 = ram_0;
        newest_1 = ram_1;
        for (probe = 0; probe < 8; probe = probe + 1) begin
          if (valid[probe] && !rows[probe]) newest_0 = entries[probe*ENTRY_W+:ENTRY_W];
          if (valid[probe] && rows[probe]) newest_1 = entries[probe*ENTRY_W+:ENTRY_W];
        end
      end

      assign slot_entry[(bank*2)*ENTRY_W+:ENTRY_W] = newest_0;
      assign slot_entry[(bank*2+1)*ENTRY_W+:ENTRY_W] = newest_1;
      assign read_data[bank*DATA_W+:DATA_W] = out_entry[1+:DATA_W];

      // The stash is a prefix of valid entries, as many as its count, and
      // leaves room for two arrivals while arrival_ready is high
      a_inv_stash :
      assert property (@(posedge clk) !started || ((valid & (valid + 8'd1)) == 8'd0
          && {1'b0, count} == {4'd0, valid[0]} + valid[1] + valid[2] + valid[3] + valid[4] + valid[5]
                               + valid[6] + valid[7]
          && (!dut.arrival_ready_reg || count <= 4'd6)));

      // The bank's read address copies hold the row of the pick in this bank,
      // and a read in flight selects the part it was made in
      wire pick_here_0 = pick_valid[0] && dut.pick_reg_seq[1:0] == bank;
      wire pick_here_1 = pick_valid[1] && dut.pick_reg_seq[SEQ_W+:2] == bank;
      wire pick_row = pick_here_0 ? dut.pick_reg_src[0] : dut.pick_reg_src[1];
      wire read_here = (read_valid[0] && dut.read_reg_bank[1:0] == bank)
                       || (read_valid[1] && dut.read_reg_bank[3:2] == bank);

      a_inv_read_addr :
      assert property (@(posedge clk) !started || (
          dut.g_bank[bank].u_bank.lookup_en_reg == (pick_here_0 || pick_here_1)
          && dut.g_bank[bank].u_bank.g_part[0].rd_en_reg == (pick_here_0 || pick_here_1)
          && (!(pick_here_0 || pick_here_1) || (dut.g_bank[bank].u_bank.lookup_row_reg == pick_row
              && dut.g_bank[bank].u_bank.g_part[0].rd_row_reg == pick_row))
          && (!read_here || dut.g_bank[bank].u_bank.part_sel_reg[0])));
    end
  endgenerate

  // No flush and no sent count reach the unit
  a_inv_quiet :
  assert property (@(posedge clk) !started || (!dut.flush_reg_valid && !dut.sent_reg_valid && !dut.flushed_valid_reg));

  // The output queue pointers, taken flags and room
  a_inv_out :
  assert property (@(posedge clk) !started || (out_count <= 3'd4 && out_wr == out_rd + out_count[1:0]
      && !out_taken[1] && (!out_taken[0] || (out_count != 3'd0 && out_second[out_rd]))
      && out_count + {2'd0, pick_valid[0]} + {2'd0, read_valid[0]} <= 3'd4));

  // Lane 1 of the pick and read registers only beside lane 0, in another bank
  a_inv_lanes :
  assert property (@(posedge clk) !started || ((!pick_valid[1] || pick_valid[0]) && (!read_valid[1] || read_valid[0])
      && (read_valid != 2'b11 || dut.read_reg_bank[1:0] != dut.read_reg_bank[3:2])
      && (pick_valid != 2'b11 || dut.pick_reg_seq[1:0] != dut.pick_reg_seq[SEQ_W+:2])));

  // Every cell in flight carries its number, and the reads name its bank
  genvar position;
  generate
    for (position = 0; position < PLACES; position = position + 1) begin : g_place
      wire [SEQ_W-1:0] seq = place_seq[position*SEQ_W+:SEQ_W];
      wire             ok;

      if (position < 2 * OUT_DEPTH) begin : g_out
        assign ok = place_data[position*DATA_W+:DATA_W] == seq[DATA_W-1:0];
      end else if (position < 2 * OUT_DEPTH + L) begin : g_read
        wire [1:0] read_bank = dut.read_reg_bank[(position-2*OUT_DEPTH)*2+:2];
        assign ok = read_bank == seq[1:0] && read_data[read_bank*DATA_W+:DATA_W] == seq[DATA_W-1:0];
      end else begin : g_pick
        wire [  SEQ_W-1:0] pick_seq = dut.pick_reg_seq[(position-2*OUT_DEPTH-L)*SEQ_W+:SEQ_W];
        wire [ENTRY_W-1:0] entry = slot_entry[{pick_seq[1:0], place_src[position]}*ENTRY_W+:ENTRY_W];
        assign ok = pick_seq == seq && entry[1+:DATA_W] == seq[DATA_W-1:0]
                    && !occ[{place_src[position], pick_seq[1:0]}];
      end

      a_inv_place :
      assert property (@(posedge clk) !started || !place_valid[position] || ok);
    end
  endgenerate

  // Per source: the counts of the model against expected, the stored cells
  // within the credits, the head bits, the loss timer's boundary and the map
  // of held numbers
  genvar source;
  genvar slot;
  generate
    for (source = 0; source < 2; source = source + 1) begin : g_source
      wire [    SEQ_W-1:0] head = expected[source*SEQ_W+:SEQ_W];
      wire [    SEQ_W-1:0] base = next[source*SEQ_W+:SEQ_W];
      wire [    GAP_W-1:0] skips = gap[source*GAP_W+:GAP_W];
      wire [    GAP_W-1:0] map = held_map[source*GAP_W+:GAP_W];
      wire [    SEQ_W-1:0] credit = freed[source*SEQ_W+:SEQ_W] + 16'd4;
      wire [          3:0] flight = source ? flight_1 : flight_0;
      wire [GAP_POS_W-1:0] top = source ? open_1[flight_1*GAP_POS_W+:GAP_POS_W] : open_0[flight_0*GAP_POS_W+:GAP_POS_W];
      wire [GAP_POS_W-1:0] skipped = source ? skipped_1 : skipped_0;
      wire [    GAP_W-1:0] earlier = source ? earlier_1 : earlier_0;
      wire                 pending = skip_valid && (skip_src == source);
      wire [          1:0] picks = (pick_valid[0] && dut.pick_reg_src[0] == source)
                                   + (pick_valid[1] && dut.pick_reg_src[1] == source);
      wire [          2:0] shift = picks + pending;
      wire [          4:0] head_bits = {1'b0, dut.head_reg[source*4+:4]};
      wire [    SEQ_W-1:0] known = dut.known_reg[source*SEQ_W+:SEQ_W];
      wire [    SEQ_W-1:0] mark = dut.mark_reg[source*SEQ_W+:SEQ_W];

      a_inv_count :
      assert property (@(posedge clk) !started || (flight <= 4'd4 && head == base + {11'd0, top} + pending
          && (skips >> top) == {GAP_W{1'b0}} && !skips[0] && freed[source*SEQ_W+:SEQ_W] == base + {11'd0, skipped}
          && consumed[source*SEQ_W+:SEQ_W] == head - picks - pending && credit - head <= 16'd4
          && !(pending && picks != 2'd0)));

      a_inv_timer :
      assert property (@(posedge clk) !started || (known - head <= credit - head
          && (!dut.armed_reg[source] || (mark - head + 16'd2 <= 16'd6 && known - mark <= 16'd6))));

      // Skipped runs: after the k-th cell in flight (k from 1) at most 3 - k
      // numbers are skipped before the next cell in flight. The run after the
      // last cell ends before the first stored cell, which exists while the
      // run is open. The newest known number is stored.
      wire [GAP_POS_W-1:0] open_place [0:4];
      wire [    SEQ_W-1:0] head_place = head - base;
      wire [GAP_POS_W-1:0] last_place = open_place[(flight == 4'd0) ? 0 : flight - 4'd1];
      wire [          3:0] ahead_occ;
      wire [          1:0] first_ahead = ahead_occ[0] ? 2'd0 : ahead_occ[1] ? 2'd1 : ahead_occ[2] ? 2'd2 : 2'd3;
      wire [    SEQ_W-1:0] known_back = known - head - 16'd1;

      for (slot = 0; slot < 5; slot = slot + 1) begin : g_open
        assign open_place[slot] = source ? open_1[slot*GAP_POS_W+:GAP_POS_W] : open_0[slot*GAP_POS_W+:GAP_POS_W];
      end

      for (slot = 0; slot < 4; slot = slot + 1) begin : g_ahead
        assign ahead_occ[slot] = occ[source*WINDOW+((head[1:0]+slot[1:0])&2'd3)];
      end

      a_inv_runs :
      assert property (@(posedge clk) !started || ((flight < 4'd2 || open_place[1] - open_place[0] <= 5'd3)
          && (flight < 4'd3 || open_place[2] - open_place[1] <= 5'd2)
          && (flight < 4'd4 || open_place[3] - open_place[2] <= 5'd1)
          && (flight == 4'd0 || ahead_occ == 4'd0
              || head_place + {14'd0, first_ahead} - {11'd0, last_place} <= 16'd4 - {12'd0, flight})
          && (flight == 4'd0 || head_place == {11'd0, last_place} + 16'd1 || ahead_occ != 4'd0)
          && (known_back >= 16'd4 || ahead_occ[known_back[1:0]])));

      for (slot = 0; slot < WINDOW; slot = slot + 1) begin : g_slot_of
        wire [        1:0] offset = slot[1:0] - head[1:0];
        wire [  SEQ_W-1:0] number = head + {14'd0, offset};
        wire [ENTRY_W-1:0] entry = slot_entry[(slot*2+source)*ENTRY_W+:ENTRY_W];

        a_inv_slot :
        assert property (@(posedge clk) !started || !occ[source*WINDOW+slot]
            || (credit - number - 16'd1 < 16'd4 && number - head < known - head
                && entry[1+:DATA_W] == number[DATA_W-1:0]));

        a_inv_head :
        assert property (@(posedge clk) !started || !head_bits[shift+slot]
            || shift + slot > 3'd3 || occ[source*WINDOW+((head[1:0]+slot[1:0])&2'd3)]);
      end

      for (slot = 0; slot < GAP_W; slot = slot + 1) begin : g_map
        wire [SEQ_W-1:0] number = base + slot;
        wire             in_flight = !skips[slot] && earlier[slot];
        wire             in_window = (number - head < 16'd4) && occ[source*WINDOW+number[1:0]];
        wire             arrived = (stored[0] && taken_src_reg[0] == source && taken_seq_reg[0+:SEQ_W] == number)
                                   || (stored[1] && taken_src_reg[1] == source && taken_seq_reg[SEQ_W+:SEQ_W] == number);

        a_inv_map :
        assert property (@(posedge clk) !started || (map[slot] == ((in_flight || in_window) && !arrived)
            && (!arrived || in_window) && (!skips[slot] || !in_window)));
      end
    end
  endgenerate

  // The arrivals stored in the cycle before are in their windows
  genvar lane;
  generate
    for (lane = 0; lane < L; lane = lane + 1) begin : g_arrived
      wire [SEQ_W-1:0] number = taken_seq_reg[lane*SEQ_W+:SEQ_W];
      wire             source = taken_src_reg[lane];

      a_inv_arrived :
      assert property (@(posedge clk) !started || !stored[lane]
          || (number - expected[source*SEQ_W+:SEQ_W] < 16'd4 && occ[{source, number[1:0]}]));
    end
  endgenerate

  // The held counts follow the unit's stored counts and cells in flight
  wire [1:0] stored_last_0 = {1'b0, stored[0] && !taken_src_reg[0]} + {1'b0, stored[1] && !taken_src_reg[1]};
  wire [1:0] stored_last_1 = {1'b0, stored[0] && taken_src_reg[0]} + {1'b0, stored[1] && taken_src_reg[1]};
  wire [OCC_W-1:0] occupied_0 = {2'd0, occ[0]} + {2'd0, occ[1]} + {2'd0, occ[2]} + {2'd0, occ[3]};
  wire [OCC_W-1:0] occupied_1 = {2'd0, occ[4]} + {2'd0, occ[5]} + {2'd0, occ[6]} + {2'd0, occ[7]};

  a_inv_held :
  assert property (@(posedge clk) !started || ((drop_valid & ~taken_reg) == 2'b00
      && dut.stored_reg == {occupied_1, occupied_0} && held_0 <= WINDOW && held_1 <= WINDOW
      && held_0 + {2'd0, stored_last_0} == {1'b0, dut.stored_reg[0+:OCC_W]} + flight_0
      && held_1 + {2'd0, stored_last_1} == {1'b0, dut.stored_reg[OCC_W+:OCC_W]} + flight_1));

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // The traces reach deliveries on both lanes, a dropped repeat, a skip while
  // an older cell is on its way, and a delivery just before a skipped number
  c_both_lanes :
  cover property (@(posedge clk) checking && handshake == 2'b11);

  c_duplicate :
  cover property (@(posedge clk) checking && drop_valid[0] && drop_cause[0+:DROP_W] == `ICK_FAB_DROP_DUPLICATE);

  c_skip_behind_cell :
  cover property (@(posedge clk) checking && skip_valid && skip_offset != 16'd0);

  c_skip_after_delivery :
  cover property (@(posedge clk) checking && handshake[0] && gap[source_0*GAP_W+1]);

`ifdef REORDER_FLUSH
  // A flush drops stored cells, a cell picked before it is still delivered,
  // and the new flow delivers
  c_flush_drops :
  cover property (@(posedge clk) checking && flushed_valid && flushed_cells != {OCC_W{1'b0}});

  c_old_after_flush :
  cover property (@(posedge clk) checking && handshake[0] && epoch_0 != flow_epoch[source_0]);

  c_new_flow :
  cover property (@(posedge clk) checking && handshake[0] && epoch_0 && flow_epoch[source_0]);
`endif

endmodule
