// =============================================================================
// ick_free_cells_checker.sv : assertions for the free-cell manager
// =============================================================================
`include "ick_defs.vh"

module ick_free_cells_checker #(
    `include "ick_params.vh"
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  init_done,
    input logic [                `ICK_LANES-1:0] rec_valid,
    input logic [          `ICK_LANES*LEN_W-1:0] rec_length,
    input logic [                `ICK_LANES-1:0] rec_credit,
    input logic [                `ICK_LANES-1:0] m_grant_valid,
    input logic [                `ICK_LANES-1:0] m_grant_ready,
    input logic [          `ICK_LANES*TAG_W-1:0] m_grant_tag,
    input logic [         `ICK_LANES*CELL_W-1:0] m_grant_cell,
    input logic [                `ICK_LANES-1:0] m_grant_first,
    input logic [                `ICK_LANES-1:0] m_grant_last,
    input logic [                `ICK_LANES-1:0] lnk_wr_valid,
    input logic [         `ICK_LANES*CELL_W-1:0] lnk_wr_addr,
    input logic [         `ICK_LANES*CELL_W-1:0] lnk_wr_data,
    input logic [                `ICK_LANES-1:0] cmp_valid,
    input logic [                `ICK_LANES-1:0] cmp_ready,
    input logic [         `ICK_LANES*CELL_W-1:0] cmp_first_cell,
    input logic [          `ICK_LANES*LEN_W-1:0] cmp_length,
    input logic [      `ICK_LANES*NUM_PORTS-1:0] cmp_dest,
    input logic [`ICK_LANES*NUM_PORTS*SEQ_W-1:0] cmp_seq,
    input logic [         `ICK_LANES*COPY_W-1:0] cmp_copies,
    input logic [                `ICK_LANES-1:0] lane_grant,
    input logic [         `ICK_LANES*CELL_W-1:0] lane_cell,
    input logic [                 NUM_BANKS-1:0] bank_pop,
    input logic [                 NUM_BANKS-1:0] offer_valid,
    input logic [                   COUNT_W-1:0] obs_free_cells,
    input logic [                   COUNT_W-1:0] held_cells
);

  localparam int LANES = `ICK_LANES;
  localparam int REC_DEPTH = 16;

  // The bank counters take the pointer count as a power of two
  initial begin
    a_cells_power_of_two : assert (NUM_CELLS == (1 << CELL_W));
  end

  // ---------------------------------------------------------------------------
  // Pointer conservation
  // ---------------------------------------------------------------------------
  a_free_count_held :
  assert property (@(posedge clk) disable iff (!rst_n) obs_free_cells == held_cells)
  else $error("free count %0d differs from pointers held %0d", obs_free_cells, held_cells);

  a_free_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) obs_free_cells <= COUNT_W'(NUM_CELLS));

  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  a_bank_pop_pair :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      bank_pop
  ) == $countones(
      lane_grant
  ));

  a_pop_offered :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_pop & ~offer_valid) == '0);

  a_pick_banks_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      &lane_grant |-> lane_cell[0+:BANK_W] != lane_cell[CELL_W+:BANK_W]);

  a_grant_cells_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      &m_grant_valid |-> m_grant_cell[0+:CELL_W] != m_grant_cell[CELL_W+:CELL_W]);

  // ---------------------------------------------------------------------------
  // Link writes of one cycle use different banks
  // ---------------------------------------------------------------------------
  a_link_banks_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      &lnk_wr_valid |-> lnk_wr_addr[0+:BANK_W] != lnk_wr_addr[CELL_W+:BANK_W]);

  // ---------------------------------------------------------------------------
  // Per-lane handshakes
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [       5:0] records;
    logic              in_packet;
    logic              link_due;
    logic [CELL_W-1:0] link_cell;

    // Records held for the lane, counted against the credits returned
    always_ff @(posedge clk) begin
      if (!rst_n) records <= '0;
      else records <= records + 6'(rec_valid[lane]) - 6'(rec_credit[lane]);
    end

    // Packet framing on the grant stream
    always_ff @(posedge clk) begin
      if (!rst_n) in_packet <= 1'b0;
      else if (m_grant_valid[lane] && m_grant_ready[lane]) in_packet <= !m_grant_last[lane];
    end

    a_record_room :
    assert property (@(posedge clk) disable iff (!rst_n) rec_valid[lane] |-> records < 6'(REC_DEPTH))
    else $error("lane %0d record buffer overflow", lane);

    a_record_length :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[lane] |-> rec_length[lane*LEN_W+:LEN_W] != 0 &&
        rec_length[lane*LEN_W+:LEN_W] <= LEN_W'(MAX_PKT_CELLS));

    a_grant_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_grant_valid[lane] && !m_grant_ready[lane] |=> m_grant_valid[lane] && $stable(
        m_grant_cell[lane*CELL_W+:CELL_W]
    ) && $stable(
        m_grant_tag[lane*TAG_W+:TAG_W]
    ) && $stable(
        m_grant_first[lane]
    ) && $stable(
        m_grant_last[lane]
    ));

    a_grant_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_grant_valid[lane] |-> m_grant_first[lane] == !in_packet);

    // Link write expected one cycle after a handshake that continues a packet
    always_ff @(posedge clk) begin
      if (!rst_n) link_due <= 1'b0;
      else link_due <= m_grant_valid[lane] && m_grant_ready[lane] && !m_grant_first[lane];
      link_cell <= m_grant_cell[lane*CELL_W+:CELL_W];
    end

    a_link_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        lnk_wr_valid[lane] == link_due &&
        (!link_due || lnk_wr_data[lane*CELL_W+:CELL_W] == link_cell));

    a_completion_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmp_valid[lane] && !cmp_ready[lane] |=> cmp_valid[lane] &&
        $stable(
        cmp_first_cell[lane*CELL_W+:CELL_W]
    ) && $stable(
        cmp_length[lane*LEN_W+:LEN_W]
    ) && $stable(
        cmp_dest[lane*NUM_PORTS+:NUM_PORTS]
    ) && $stable(
        cmp_seq[lane*NUM_PORTS*SEQ_W+:NUM_PORTS*SEQ_W]
    ) && $stable(
        cmp_copies[lane*COPY_W+:COPY_W]
    ));

    a_completion_follows_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_grant_valid[lane] && m_grant_ready[lane] && m_grant_last[lane] |=> cmp_valid[lane]);
  end

endmodule

bind ick_free_cells ick_free_cells_checker #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_CLASSES  (NUM_CLASSES),
    .NUM_CELLS    (NUM_CELLS),
    .MAX_PKT_CELLS(MAX_PKT_CELLS),
    .DESC_PER_POOL(DESC_PER_POOL)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (init_done),
    .rec_valid     (rec_valid),
    .rec_length    (rec_length),
    .rec_credit    (rec_credit),
    .m_grant_valid (m_grant_valid),
    .m_grant_ready (m_grant_ready),
    .m_grant_tag   (m_grant_tag),
    .m_grant_cell  (m_grant_cell),
    .m_grant_first (m_grant_first),
    .m_grant_last  (m_grant_last),
    .lnk_wr_valid  (lnk_wr_valid),
    .lnk_wr_addr   (lnk_wr_addr),
    .lnk_wr_data   (lnk_wr_data),
    .cmp_valid     (cmp_valid),
    .cmp_ready     (cmp_ready),
    .cmp_first_cell(cmp_first_cell),
    .cmp_length    (cmp_length),
    .cmp_dest      (cmp_dest),
    .cmp_seq       (cmp_seq),
    .cmp_copies    (cmp_copies),
    .lane_grant    (lane_grant),
    .lane_cell     (lane_cell),
    .bank_pop      (bank_pop),
    .offer_valid   (offer_valid),
    .obs_free_cells(obs_free_cells),
    .held_cells    (held_cells)
);
