// =============================================================================
// ick_free_cells_chain_checker.sv : cell links and completions of each lane
// =============================================================================
`include "ick_defs.vh"

module ick_free_cells_chain_checker #(
    `include "ick_params.vh"
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire [       `ICK_LANES-1:0] m_grant_valid,
    input wire [       `ICK_LANES-1:0] m_grant_ready,
    input wire [`ICK_LANES*CELL_W-1:0] m_grant_cell,
    input wire [       `ICK_LANES-1:0] m_grant_first,
    input wire [       `ICK_LANES-1:0] m_grant_last,
    input wire [       `ICK_LANES-1:0] lnk_wr_valid,
    input wire [`ICK_LANES*CELL_W-1:0] lnk_wr_addr,
    input wire [`ICK_LANES*CELL_W-1:0] lnk_wr_data,
    input wire [       `ICK_LANES-1:0] cmp_valid,
    input wire [       `ICK_LANES-1:0] cmp_ready,
    input wire [`ICK_LANES*CELL_W-1:0] cmp_first_cell
);

  // ---------------------------------------------------------------------------
  // Model sizes
  // ---------------------------------------------------------------------------
  // A lane holds three completions. The model keeps one entry more, so an
  // extra completion shows as a failure and not as a wrap.
  localparam L = `ICK_LANES;
  localparam DONE_SLOTS = 4;
  localparam DONE_W = 3;

  reg  armed = 1'b0;
  wire live = armed && rst_n;

  genvar lane;
  generate
    for (lane = 0; lane < L; lane = lane + 1) begin : g_lane
      wire              fire = m_grant_valid[lane] && m_grant_ready[lane];
      wire [CELL_W-1:0] granted = m_grant_cell[lane*CELL_W+:CELL_W];
      wire              first = m_grant_first[lane];
      wire              last = m_grant_last[lane];
      wire              popped = cmp_valid[lane] && cmp_ready[lane];

      // -----------------------------------------------------------------------
      // Model state
      // -----------------------------------------------------------------------
      reg               fired_d1;
      reg               first_d1;
      reg  [CELL_W-1:0] cell_d1;
      reg  [CELL_W-1:0] before_d1;
      reg  [CELL_W-1:0] latest;
      reg  [CELL_W-1:0] packet_first;
      reg  [CELL_W-1:0] done_first                                        [DONE_SLOTS];
      reg  [DONE_W-1:0] done_count;

      wire [CELL_W-1:0] head_first = done_first[0];

      always @(posedge clk) begin
        integer slot;
        integer kept;
        fired_d1  <= live && fire;
        first_d1  <= first;
        cell_d1   <= granted;
        before_d1 <= latest;
        if (fire) latest <= granted;

        if (!live) begin
          done_count <= {DONE_W{1'b0}};
        end else begin
          if (fire && first) packet_first <= granted;

          // Whole packets wait in order for their completion
          kept = int'(done_count) - int'(popped);
          if (popped) begin
            for (slot = 0; slot + 1 < DONE_SLOTS; slot = slot + 1) begin
              done_first[slot] <= done_first[slot+1];
            end
          end
          if (fire && last && kept < DONE_SLOTS) done_first[kept] <= first ? granted : packet_first;
          done_count <= DONE_W'(kept + int'(fire && last));
        end
      end

      // -----------------------------------------------------------------------
      // Properties
      // -----------------------------------------------------------------------
      // A cell granted after the first of its packet is written as the link
      // of the cell granted before it, in the next cycle, and no other link
      // is written. A completion carries the first cell of the oldest whole
      // packet of its lane. Its length is the record's, which the grants
      // follow (a_grant_owed in the core checker).
      wire link_ok = lnk_wr_valid[lane] == (fired_d1 && !first_d1) &&
          (!lnk_wr_valid[lane] ||
           (lnk_wr_addr[lane*CELL_W+:CELL_W] == before_d1 &&
            lnk_wr_data[lane*CELL_W+:CELL_W] == cell_d1));

      wire completion_ok = !cmp_valid[lane] ||
          (done_count != 0 && cmp_first_cell[lane*CELL_W+:CELL_W] == head_first);

      wire room_ok = !(fire && last) || int'(done_count) - int'(popped) < DONE_SLOTS;

      a_chain_link :
      assert property (@(posedge clk) !live || link_ok);

      a_chain_completion :
      assert property (@(posedge clk) !live || completion_ok);

      a_chain_room :
      assert property (@(posedge clk) !live || room_ok);

      c_chain_link :
      cover property (@(posedge clk) live && lnk_wr_valid[lane] && done_count != 0);

      c_chain_completions :
      cover property (@(posedge clk) live && popped && done_count == 3);
    end
  endgenerate

  always @(posedge clk) if (!rst_n) armed <= 1'b1;

endmodule

bind ick_free_cells ick_free_cells_chain_checker #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_CLASSES  (NUM_CLASSES),
    .NUM_CELLS    (NUM_CELLS),
    .MAX_PKT_CELLS(MAX_PKT_CELLS),
    .DESC_PER_POOL(DESC_PER_POOL)
) u_chain_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_grant_valid (m_grant_valid),
    .m_grant_ready (m_grant_ready),
    .m_grant_cell  (m_grant_cell),
    .m_grant_first (m_grant_first),
    .m_grant_last  (m_grant_last),
    .lnk_wr_valid  (lnk_wr_valid),
    .lnk_wr_addr   (lnk_wr_addr),
    .lnk_wr_data   (lnk_wr_data),
    .cmp_valid     (cmp_valid),
    .cmp_ready     (cmp_ready),
    .cmp_first_cell(cmp_first_cell)
);
