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
  // lane handshakes. No sent count and no flush is given. The loss timeout is
  // longer than a bounded trace, so no skip happens in one.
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

`ifdef REORDER_NO_SKIP
  // The loss timer can expire after 2^16 cycles, so a proof without a bound
  // covers the traces up to the first skip
  always @(*) begin
    if (started) assume (!skip_valid);
  end
`endif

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

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // These close the unbounded proof of the properties above. They tie the
  // unit's state to the sender model: the cells of a source on their way to
  // the lanes carry the numbers from next on, in order, and every stored
  // cell lies in its credit and is the newest stash or RAM entry of its slot.
  localparam OUT_DEPTH = 4;
  localparam CELL_W = NODE_W + 1 + DATA_W;
  localparam ENTRY_W = DATA_W + 1;
  localparam PLACES = 2 * OUT_DEPTH + 2 * L;

  wire [           2:0] out_count = dut.u_out.count_reg;
  wire [           1:0] out_rd = dut.u_out.rd_ptr_reg;
  wire [           1:0] out_wr = dut.u_out.wr_ptr_reg;
  wire [           1:0] out_taken = dut.u_out.taken_reg;
  wire [ OUT_DEPTH-1:0] out_second = dut.u_out.second_reg;
  wire [OUT_DEPTH*2*CELL_W-1:0] out_pairs = dut.u_out.pair_reg;
  wire [       L-1:0] pick_valid = dut.pick_reg_valid;
  wire [       L-1:0] read_valid = dut.read_reg_valid;
  wire [ 2*SEQ_W-1:0] expected = dut.expected_reg;
  wire [ 2*WINDOW-1:0] occ = dut.occ_reg;

  // Cells on their way to the lanes, oldest first: the output queue from its
  // head, then the read and pick registers
  reg  [  PLACES-1:0] place_valid;
  reg  [  PLACES-1:0] place_src;
  reg  [PLACES*DATA_W-1:0] place_data;
  reg  [PLACES*SEQ_W-1:0] place_seq;
  reg  [         3:0] flight_0;
  reg  [         3:0] flight_1;
  reg  [         1:0] pair_index;
  reg  [  2*CELL_W-1:0] pair_cells;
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
      place_seq[place*SEQ_W+:SEQ_W] = place_src[place] ? next_1 + {12'd0, flight_1} : next_0 + {12'd0, flight_0};
      if (place_valid[place] && place_src[place]) flight_1 = flight_1 + 4'd1;
      if (place_valid[place] && !place_src[place]) flight_0 = flight_0 + 4'd1;
    end
  end

  // Newest entry of each slot: the last matching stash entry, else the RAM
  wire [4*2*ENTRY_W-1:0] slot_entry;
  wire [         4-1:0] read_entry_data_ok;
  wire [         4*DATA_W-1:0] read_data;

  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_slot
      wire [         7:0] valid = dut.g_bank[bank].u_bank.valid_reg;
      wire [         7:0] rows = dut.g_bank[bank].u_bank.row_reg;
      wire [8*ENTRY_W-1:0] entries = dut.g_bank[bank].u_bank.entry_reg;
      wire [         3:0] count = dut.g_bank[bank].u_bank.count_reg;
      wire [ ENTRY_W-1:0] ram_0 = dut.g_bank[bank].u_bank.u_ram.g_flops.mem[0];
      wire [ ENTRY_W-1:0] ram_1 = dut.g_bank[bank].u_bank.u_ram.g_flops.mem[1];
      wire [ ENTRY_W-1:0] out_entry = dut.g_bank[bank].u_bank.fwd_hit ? dut.g_bank[bank].u_bank.fwd_entry
                                      : dut.g_bank[bank].u_bank.u_ram.g_flops.rd_data_reg;
      reg  [ ENTRY_W-1:0] newest_0;
      reg  [ ENTRY_W-1:0] newest_1;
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

  // Each source's expected number follows its cells in flight, which are
  // within its credits
  a_inv_flight :
  assert property (@(posedge clk) !started || (next_0 == freed_0 && next_1 == freed_1
      && expected[0+:SEQ_W] == next_0 + {12'd0, flight_0} && expected[SEQ_W+:SEQ_W] == next_1 + {12'd0, flight_1}
      && flight_0 <= 4'd4 && flight_1 <= 4'd4));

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
        wire [ SEQ_W-1:0] pick_seq = dut.pick_reg_seq[(position-2*OUT_DEPTH-L)*SEQ_W+:SEQ_W];
        wire [ENTRY_W-1:0] entry = slot_entry[{pick_seq[1:0], place_src[position]}*ENTRY_W+:ENTRY_W];
        assign ok = pick_seq == seq && entry[1+:DATA_W] == seq[DATA_W-1:0]
                    && !occ[{place_src[position], pick_seq[1:0]}];
      end

      a_inv_place :
      assert property (@(posedge clk) !started || !place_valid[position] || ok);
    end
  endgenerate

  // Every stored cell lies within its credits and is the newest entry of
  // its slot, and the head bits, corrected as stage P corrects them, show
  // only stored cells
  genvar source;
  genvar slot;
  generate
    for (source = 0; source < 2; source = source + 1) begin : g_source
      wire [SEQ_W-1:0] head = expected[source*SEQ_W+:SEQ_W];
      wire [SEQ_W-1:0] credit = source ? freed_1 + 16'd4 : freed_0 + 16'd4;
      wire [      1:0] shift = (pick_valid[0] && dut.pick_reg_src[0] == source)
                               + (pick_valid[1] && dut.pick_reg_src[1] == source);
      wire [      4:0] head_bits = {1'b0, dut.head_reg[source*4+:4]};

      for (slot = 0; slot < WINDOW; slot = slot + 1) begin : g_slot_of
        wire [      1:0] offset = slot[1:0] - head[1:0];
        wire [SEQ_W-1:0] number = head + {14'd0, offset};
        wire [ENTRY_W-1:0] entry = slot_entry[(slot*2+source)*ENTRY_W+:ENTRY_W];

        a_inv_slot :
        assert property (@(posedge clk) !started || !occ[source*WINDOW+slot]
            || (credit - number - 16'd1 < 16'd4 && entry[1+:DATA_W] == number[DATA_W-1:0]));

        a_inv_head :
        assert property (@(posedge clk) !started || !head_bits[{1'b0, shift}+slot]
            || {1'b0, shift} + slot > 3'd3 || occ[source*WINDOW+((head[1:0]+slot[1:0])&2'd3)]);
      end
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

  // The traces reach deliveries on both lanes and a dropped repeat
  c_both_lanes :
  cover property (@(posedge clk) checking && handshake == 2'b11);

  c_duplicate :
  cover property (@(posedge clk) checking && drop_valid[0] && drop_cause[0+:DROP_W] == `ICK_FAB_DROP_DUPLICATE);

endmodule
