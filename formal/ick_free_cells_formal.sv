// =============================================================================
// ick_free_cells_formal.sv : cell conservation proof harness
// =============================================================================
`include "ick_defs.vh"

module ick_free_cells_formal #(
    parameter NUM_CELLS      = 16,
    parameter MAX_WAIT       = 24,
    localparam CELL_W        = $clog2(NUM_CELLS)
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire [       `ICK_LANES-1:0] rec_valid,
    input wire [     `ICK_LANES*3-1:0] rec_length,
    input wire [       `ICK_LANES-1:0] m_grant_ready,
    input wire [       `ICK_LANES-1:0] cmp_ready,
    input wire [       `ICK_LANES-1:0] rel_valid,
    input wire [       `ICK_LANES-1:0] rel_last,
    input wire [`ICK_LANES*CELL_W-1:0] rel_cell
);

  // ---------------------------------------------------------------------------
  // Geometry under proof
  // ---------------------------------------------------------------------------
  localparam NUM_PORTS     = 2;
  localparam NUM_CLASSES   = 1;
  localparam MAX_PKT_CELLS = 4;
  localparam COUNT_W       = CELL_W + 1;
  localparam LEN_W         = 3;
  localparam TAG_W         = `ICK_TAG_W;
  localparam SEQ_W         = `ICK_SEQ_W;
  localparam CLASS_W       = 1;
  localparam GROUP_W       = 2;
  localparam COPY_W        = 2;
  localparam BANK_W        = `ICK_BANK_W;
  localparam REC_DEPTH     = 16;
  localparam OWED_W        = 7;
  localparam WAIT_W        = 6;
  localparam L             = `ICK_LANES;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire                         init_done;
  wire [L-1:0]                 rec_credit;
  wire [L-1:0]                 m_grant_valid;
  wire [L*TAG_W-1:0]           m_grant_tag;
  wire [L*CELL_W-1:0]          m_grant_cell;
  wire [L-1:0]                 m_grant_first;
  wire [L-1:0]                 m_grant_last;
  wire [L-1:0]                 lnk_wr_valid;
  wire [L*CELL_W-1:0]          lnk_wr_addr;
  wire [L*CELL_W-1:0]          lnk_wr_data;
  wire [L-1:0]                 cmp_valid;
  wire [L*CELL_W-1:0]          cmp_first_cell;
  wire [L*LEN_W-1:0]           cmp_length;
  wire [L*NUM_PORTS-1:0]       cmp_dest;
  wire [L*CLASS_W-1:0]         cmp_class;
  wire [L*NUM_PORTS*SEQ_W-1:0] cmp_seq;
  wire [L-1:0]                 cmp_charge;
  wire [L*GROUP_W-1:0]         cmp_group;
  wire [L*COPY_W-1:0]          cmp_copies;
  wire [COUNT_W-1:0]           obs_free_cells;

  ick_free_cells #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(NUM_CELLS / 2)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .rec_valid     (rec_valid),
      .rec_tag       ({(L * TAG_W) {1'b0}}),
      .rec_length    (rec_length),
      .rec_dest      ({L{2'b01}}),
      .rec_class     ({(L * CLASS_W) {1'b0}}),
      .rec_seq       ({(L * NUM_PORTS * SEQ_W) {1'b0}}),
      .rec_charge    ({L{1'b0}}),
      .rec_group     ({(L * GROUP_W) {1'b0}}),
      .rec_copies    ({L{2'd1}}),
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
      .cmp_class     (cmp_class),
      .cmp_seq       (cmp_seq),
      .cmp_charge    (cmp_charge),
      .cmp_group     (cmp_group),
      .cmp_copies    (cmp_copies),
      .rel_valid     (rel_valid),
      .rel_last      (rel_last),
      .rel_cell      (rel_cell),
      .obs_free_cells(obs_free_cells)
  );

  // ---------------------------------------------------------------------------
  // Lane views
  // ---------------------------------------------------------------------------
  wire [CELL_W-1:0] grant_cell_0 = m_grant_cell[0+:CELL_W];
  wire [CELL_W-1:0] grant_cell_1 = m_grant_cell[CELL_W+:CELL_W];
  wire [CELL_W-1:0] rel_cell_0   = rel_cell[0+:CELL_W];
  wire [CELL_W-1:0] rel_cell_1   = rel_cell[CELL_W+:CELL_W];
  wire [CELL_W-1:0] link_addr_0  = lnk_wr_addr[0+:CELL_W];
  wire [CELL_W-1:0] link_addr_1  = lnk_wr_addr[CELL_W+:CELL_W];
  wire [L-1:0]      taken        = m_grant_valid & m_grant_ready;
  wire [L-1:0]      freed        = rel_valid & rel_last;

  // ---------------------------------------------------------------------------
  // Shadow state
  // ---------------------------------------------------------------------------
  // A pointer is held from the cycle after its grant handshake up to and
  // including the cycle of its release, the span in which obs_free_cells
  // leaves it out.
  reg                 started = 1'b0;
  reg [NUM_CELLS-1:0] held;
  reg [COUNT_W-1:0]   held_count;
  reg [5:0]           records_0;
  reg [5:0]           records_1;
  reg [OWED_W-1:0]    owed_0;
  reg [OWED_W-1:0]    owed_1;
  reg [WAIT_W-1:0]    wait_0;
  reg [WAIT_W-1:0]    wait_1;

  wire [COUNT_W-1:0] pointers_offered =
      {{(COUNT_W - 1) {1'b0}}, m_grant_valid[0]} + {{(COUNT_W - 1) {1'b0}}, m_grant_valid[1]};
  wire               pointer_free = (obs_free_cells > pointers_offered);
  wire               all_ready    = (&m_grant_ready) && (&cmp_ready);
  wire               checking     = started && rst_n && init_done;

  wire [LEN_W-1:0]   length_0 = rec_length[0+:LEN_W];
  wire [LEN_W-1:0]   length_1 = rec_length[LEN_W+:LEN_W];

  // Lane owing cells with every ready high and no grant presented
  wire waiting_0 = checking && all_ready && (owed_0 != {OWED_W{1'b0}}) && !m_grant_valid[0];
  wire waiting_1 = checking && all_ready && (owed_1 != {OWED_W{1'b0}}) && !m_grant_valid[1];

  always @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      held       <= {NUM_CELLS{1'b0}};
      held_count <= {COUNT_W{1'b0}};
      records_0 <= 6'd0;
      records_1 <= 6'd0;
      owed_0    <= {OWED_W{1'b0}};
      owed_1    <= {OWED_W{1'b0}};
      wait_0    <= {WAIT_W{1'b0}};
      wait_1    <= {WAIT_W{1'b0}};
    end else begin
      // Held pointers
      if (freed[0]) held[rel_cell_0] <= 1'b0;
      if (freed[1]) held[rel_cell_1] <= 1'b0;
      if (taken[0]) held[grant_cell_0] <= 1'b1;
      if (taken[1]) held[grant_cell_1] <= 1'b1;
      held_count <= held_count +
                    {{(COUNT_W - 1) {1'b0}}, taken[0]} + {{(COUNT_W - 1) {1'b0}}, taken[1]} -
                    {{(COUNT_W - 1) {1'b0}}, freed[0]} - {{(COUNT_W - 1) {1'b0}}, freed[1]};

      // Records and cells owed by each lane
      records_0 <= records_0 + {5'd0, rec_valid[0]} - {5'd0, rec_credit[0]};
      records_1 <= records_1 + {5'd0, rec_valid[1]} - {5'd0, rec_credit[1]};

      owed_0 <= owed_0 + (rec_valid[0] ? {{(OWED_W - LEN_W) {1'b0}}, length_0} : {OWED_W{1'b0}}) -
                {{(OWED_W - 1) {1'b0}}, taken[0]};
      owed_1 <= owed_1 + (rec_valid[1] ? {{(OWED_W - LEN_W) {1'b0}}, length_1} : {OWED_W{1'b0}}) -
                {{(OWED_W - 1) {1'b0}}, taken[1]};

      // A cycle without a free pointer pauses the wait count but does not
      // clear it, so a lane cannot be starved by a pointer that is taken by
      // the other lane as soon as it comes back.
      if (!waiting_0) wait_0 <= {WAIT_W{1'b0}};
      else if (pointer_free) wait_0 <= wait_0 + 1'b1;
      if (!waiting_1) wait_1 <= {WAIT_W{1'b0}};
      else if (pointer_free) wait_1 <= wait_1 + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (!started) assume (!rst_n);

    // Records come from admission after initialization, within the credits
    if (rec_valid != {L{1'b0}}) assume (rst_n && init_done);
    if (rec_valid[0]) assume (records_0 < REC_DEPTH);
    if (rec_valid[1]) assume (records_1 < REC_DEPTH);
    if (rec_valid[0]) assume (length_0 != 0 && length_0 <= MAX_PKT_CELLS);
    if (rec_valid[1]) assume (length_1 != 0 && length_1 <= MAX_PKT_CELLS);

    // Departures only of held pointers, the last one at most once
    if (rel_valid != {L{1'b0}}) assume (rst_n);
    if (rel_valid[0]) assume (held[rel_cell_0]);
    if (rel_valid[1]) assume (held[rel_cell_1]);
    if (&freed) assume (rel_cell_0 != rel_cell_1);
  end

  // ---------------------------------------------------------------------------
  // No duplicate grant
  // ---------------------------------------------------------------------------
  a_grant_not_held_0 :
  assert property (@(posedge clk) !(started && rst_n) || !m_grant_valid[0] || !held[grant_cell_0]);

  a_grant_not_held_1 :
  assert property (@(posedge clk) !(started && rst_n) || !m_grant_valid[1] || !held[grant_cell_1]);

  a_grant_lanes_differ :
  assert property (@(posedge clk)
      !(started && rst_n) || !(&m_grant_valid) || (grant_cell_0 != grant_cell_1));

  // ---------------------------------------------------------------------------
  // Nothing lost
  // ---------------------------------------------------------------------------
  a_cells_conserved :
  assert property (@(posedge clk)
      !checking || (obs_free_cells + held_count == NUM_CELLS[COUNT_W-1:0]));

  // ---------------------------------------------------------------------------
  // Link writes in different banks
  // ---------------------------------------------------------------------------
  a_link_banks_differ :
  assert property (@(posedge clk)
      !(started && rst_n) || !(&lnk_wr_valid) ||
      (link_addr_0[BANK_W-1:0] != link_addr_1[BANK_W-1:0]));

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  a_progress_0 :
  assert property (@(posedge clk) !checking || (wait_0 <= MAX_WAIT));

  a_progress_1 :
  assert property (@(posedge clk) !checking || (wait_1 <= MAX_WAIT));

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  reg [NUM_CELLS-1:0] returned;

  always @(posedge clk) begin
    if (!rst_n) returned <= {NUM_CELLS{1'b0}};
    else begin
      if (freed[0]) returned[rel_cell_0] <= 1'b1;
      if (freed[1]) returned[rel_cell_1] <= 1'b1;
    end
  end

  c_regrant :
  cover property (@(posedge clk) checking && m_grant_valid[0] && returned[grant_cell_0]);

  c_release_one_bank :
  cover property (@(posedge clk)
      checking && (&freed) && (rel_cell_0[BANK_W-1:0] == rel_cell_1[BANK_W-1:0]));

  c_all_held :
  cover property (@(posedge clk) checking && (held_count == NUM_CELLS[COUNT_W-1:0]));

  c_long_wait :
  cover property (@(posedge clk) checking && (wait_1 == 8));

  // ---------------------------------------------------------------------------
  // Pointer places
  // ---------------------------------------------------------------------------
  // Every pointer is in exactly one place: held, on a grant stream, or in its
  // bank as a fresh pointer, an out entry, the hold register, a pending read
  // or a stored pair. These invariants make the no-duplicate properties
  // inductive, and they name internal registers of the banks for that reason.
  localparam INDEX_W   = CELL_W - BANK_W;
  localparam PAIRS     = NUM_CELLS / (2 * `ICK_BANKS);
  localparam PAIR_W    = (PAIRS > 1) ? $clog2(PAIRS) : 1;
  localparam OUT_DEPTH = 4;
  localparam PLACE_W   = 6;

  genvar bank;
  generate
    for (bank = 0; bank < `ICK_BANKS; bank = bank + 1) begin : g_bank_state
      wire [INDEX_W:0]  fresh     = dut.g_bank[bank].u_bank.fresh_reg;
      wire [2:0]        out_count = dut.g_bank[bank].u_bank.out_count_reg;
      wire [PAIR_W:0]   stored    = dut.g_bank[bank].u_bank.stored_reg;
      wire [PAIR_W-1:0] rd_ptr    = dut.g_bank[bank].u_bank.rd_ptr_reg;
      wire [PAIR_W-1:0] wr_ptr    = dut.g_bank[bank].u_bank.wr_ptr_reg;
      wire              pending   = dut.g_bank[bank].u_bank.read_pending_reg;

      a_bank_state :
      assert property (@(posedge clk)
          !(started && rst_n) ||
          (fresh <= (1 << INDEX_W) && stored <= PAIRS && out_count + {pending, 1'b0} <= OUT_DEPTH &&
           (PAIRS == 1 || wr_ptr == rd_ptr + stored[PAIR_W-1:0])));
    end
  endgenerate

  genvar pointer;
  generate
    for (pointer = 0; pointer < NUM_CELLS; pointer = pointer + 1) begin : g_place
      localparam              BANK  = pointer % `ICK_BANKS;
      localparam [INDEX_W-1:0] INDEX = pointer / `ICK_BANKS;

      wire [INDEX_W:0]      fresh     = dut.g_bank[BANK].u_bank.fresh_reg;
      wire [2:0]            out_count = dut.g_bank[BANK].u_bank.out_count_reg;
      wire [PAIR_W:0]       stored    = dut.g_bank[BANK].u_bank.stored_reg;
      wire [PAIR_W-1:0]     rd_ptr    = dut.g_bank[BANK].u_bank.rd_ptr_reg;
      wire                  pending   = dut.g_bank[BANK].u_bank.read_pending_reg;
      wire                  hold      = dut.g_bank[BANK].u_bank.hold_valid_reg;
      wire [INDEX_W-1:0]    hold_index = dut.g_bank[BANK].u_bank.hold_index_reg;
      wire [2*INDEX_W-1:0]  read_data = dut.g_bank[BANK].u_bank.u_pairs.g_flops.rd_data_reg;
      wire                  grant_0   = dut.g_lane[0].u_engine.grant_valid_reg &&
                                        (dut.g_lane[0].u_engine.grant_cell_reg == pointer);
      wire                  grant_1   = dut.g_lane[1].u_engine.grant_valid_reg &&
                                        (dut.g_lane[1].u_engine.grant_cell_reg == pointer);

      reg [PLACE_W-1:0]     places;
      reg [2*INDEX_W-1:0]   pair;
      integer               slot;
      always @(*) begin
        places = {{(PLACE_W - 1) {1'b0}}, held[pointer]} +
                 {{(PLACE_W - 1) {1'b0}}, grant_0} + {{(PLACE_W - 1) {1'b0}}, grant_1} +
                 {{(PLACE_W - 1) {1'b0}}, !fresh[INDEX_W] && (INDEX >= fresh[INDEX_W-1:0])} +
                 {{(PLACE_W - 1) {1'b0}}, hold && (hold_index == INDEX)} +
                 {{(PLACE_W - 1) {1'b0}}, pending && (read_data[0+:INDEX_W] == INDEX)} +
                 {{(PLACE_W - 1) {1'b0}}, pending && (read_data[INDEX_W+:INDEX_W] == INDEX)};
        for (slot = 0; slot < OUT_DEPTH; slot = slot + 1) begin
          places = places + {{(PLACE_W - 1) {1'b0}},
                             (slot < out_count) && (dut.g_bank[BANK].u_bank.out_index_reg[slot] == INDEX)};
        end
        for (slot = 0; slot < PAIRS; slot = slot + 1) begin
          pair = dut.g_bank[BANK].u_bank.u_pairs.g_flops.mem[(PAIRS == 1) ? 0 : rd_ptr+slot[PAIR_W-1:0]];
          places = places + {{(PLACE_W - 1) {1'b0}}, (slot < stored) && (pair[0+:INDEX_W] == INDEX)} +
                            {{(PLACE_W - 1) {1'b0}}, (slot < stored) && (pair[INDEX_W+:INDEX_W] == INDEX)};
        end
      end

      a_one_place :
      assert property (@(posedge clk) !(started && rst_n) || places == 1);
    end
  endgenerate

  a_free_count :
  assert property (@(posedge clk) !(started && rst_n) || dut.held_cells == obs_free_cells);

endmodule
