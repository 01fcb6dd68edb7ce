// =============================================================================
// ick_free_cells.v : free cell pointers and the two grant engines
// =============================================================================
`include "ick_defs.vh"

module ick_free_cells #(
    `include "ick_params.vh"
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_done,

    // Admitted records
    input  wire [                `ICK_LANES-1:0] rec_valid,
    input  wire [          `ICK_LANES*TAG_W-1:0] rec_tag,
    input  wire [          `ICK_LANES*LEN_W-1:0] rec_length,
    input  wire [      `ICK_LANES*NUM_PORTS-1:0] rec_dest,
    input  wire [        `ICK_LANES*CLASS_W-1:0] rec_class,
    input  wire [`ICK_LANES*NUM_PORTS*SEQ_W-1:0] rec_seq,
    input  wire [                `ICK_LANES-1:0] rec_charge,
    input  wire [        `ICK_LANES*GROUP_W-1:0] rec_group,
    input  wire [         `ICK_LANES*COPY_W-1:0] rec_copies,
    output wire [                `ICK_LANES-1:0] rec_credit,

    // Cell grants
    output wire [       `ICK_LANES-1:0] m_grant_valid,
    input  wire [       `ICK_LANES-1:0] m_grant_ready,
    output wire [ `ICK_LANES*TAG_W-1:0] m_grant_tag,
    output wire [`ICK_LANES*CELL_W-1:0] m_grant_cell,
    output wire [       `ICK_LANES-1:0] m_grant_first,
    output wire [       `ICK_LANES-1:0] m_grant_last,

    // Cell link writes
    output wire [       `ICK_LANES-1:0] lnk_wr_valid,
    output wire [`ICK_LANES*CELL_W-1:0] lnk_wr_addr,
    output wire [`ICK_LANES*CELL_W-1:0] lnk_wr_data,

    // Completed packets
    output wire [                `ICK_LANES-1:0] cmp_valid,
    input  wire [                `ICK_LANES-1:0] cmp_ready,
    output wire [         `ICK_LANES*CELL_W-1:0] cmp_first_cell,
    output wire [          `ICK_LANES*LEN_W-1:0] cmp_length,
    output wire [      `ICK_LANES*NUM_PORTS-1:0] cmp_dest,
    output wire [        `ICK_LANES*CLASS_W-1:0] cmp_class,
    output wire [`ICK_LANES*NUM_PORTS*SEQ_W-1:0] cmp_seq,
    output wire [                `ICK_LANES-1:0] cmp_charge,
    output wire [        `ICK_LANES*GROUP_W-1:0] cmp_group,
    output wire [         `ICK_LANES*COPY_W-1:0] cmp_copies,

    // Released cells
    input wire [       `ICK_LANES-1:0] rel_valid,
    input wire [       `ICK_LANES-1:0] rel_last,
    input wire [`ICK_LANES*CELL_W-1:0] rel_cell,

    output wire [COUNT_W-1:0] obs_free_cells
);

  localparam LANES = `ICK_LANES;
  localparam INDEX_W = CELL_W - BANK_W;

  // ---------------------------------------------------------------------------
  // Bank and lane signals
  // ---------------------------------------------------------------------------
  wire [            NUM_BANKS-1:0] offer_valid;
  wire [    NUM_BANKS*INDEX_W-1:0] offer_index;
  wire [            NUM_BANKS-1:0] bank_pop;
  wire [NUM_BANKS*(INDEX_W+1)-1:0] bank_level;

  wire [                LANES-1:0] lane_want;
  wire [                LANES-1:0] lane_live;
  wire [      LANES*NUM_BANKS-1:0] lane_pending_bank;
  wire [      LANES*NUM_BANKS-1:0] lane_granted_bank;
  wire [                LANES-1:0] lane_grant;
  wire [         LANES*CELL_W-1:0] lane_cell;
  wire [                LANES-1:0] lane_taken;

  wire [                LANES-1:0] release_valid = rel_valid & rel_last;

  // ---------------------------------------------------------------------------
  // Free-pointer banks
  // ---------------------------------------------------------------------------
  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      wire [LANES-1:0] push_valid;
      wire [LANES*INDEX_W-1:0] push_index;

      genvar push_lane;
      for (push_lane = 0; push_lane < LANES; push_lane = push_lane + 1) begin : g_push
        assign push_valid[push_lane] = release_valid[push_lane] && (rel_cell[push_lane*CELL_W+:BANK_W] == bank);
        assign push_index[push_lane*INDEX_W+:INDEX_W] = rel_cell[push_lane*CELL_W+BANK_W+:INDEX_W];
      end

      ick_free_bank #(
          .NUM_PORTS    (NUM_PORTS),
          .NUM_CLASSES  (NUM_CLASSES),
          .NUM_CELLS    (NUM_CELLS),
          .MAX_PKT_CELLS(MAX_PKT_CELLS),
          .DESC_PER_POOL(DESC_PER_POOL)
      ) u_bank (
          .clk        (clk),
          .rst_n      (rst_n),
          .push_valid (push_valid),
          .push_index (push_index),
          .offer_valid(offer_valid[bank]),
          .offer_index(offer_index[bank*INDEX_W+:INDEX_W]),
          .pop        (bank_pop[bank]),
          .level      (bank_level[bank*(INDEX_W+1)+:INDEX_W+1])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Pointer allocation
  // ---------------------------------------------------------------------------
  // A lane that will write a link from its new pointer keeps away from the
  // banks of the other lane's outstanding link writes, and the two picks of a
  // cycle use different banks, so the link writes of any later cycle fall in
  // different banks. Lane 0 searches the banks upwards and lane 1 downwards,
  // which keeps the lanes apart. When both want one bank, the lane holding the
  // turn gets it and the turn passes.
  //
  // The picks are worked out for all four values of m_grant_ready and selected
  // by it at the end, which keeps the input off the long path. A taken grant
  // register also retires the pending link write of its lane, because that
  // write goes out before any write from a pointer picked now.
  localparam CASES = 4;

  reg turn_reg;

  function automatic [NUM_BANKS-1:0] lowest;
    input [NUM_BANKS-1:0] mask;
    begin
      lowest = mask & (~mask + 1'b1);
    end
  endfunction

  function automatic [NUM_BANKS-1:0] reversed;
    input [NUM_BANKS-1:0] mask;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < NUM_BANKS; bit_index = bit_index + 1) begin
        reversed[bit_index] = mask[NUM_BANKS-1-bit_index];
      end
    end
  endfunction

  wire [      NUM_BANKS-1:0] pending_bank_0 = lane_pending_bank[0+:NUM_BANKS];
  wire [      NUM_BANKS-1:0] pending_bank_1 = lane_pending_bank[NUM_BANKS+:NUM_BANKS];
  wire [      NUM_BANKS-1:0] granted_bank_0 = lane_granted_bank[0+:NUM_BANKS];
  wire [      NUM_BANKS-1:0] granted_bank_1 = lane_granted_bank[NUM_BANKS+:NUM_BANKS];

  wire [NUM_BANKS*CASES-1:0] case_pick_0;
  wire [NUM_BANKS*CASES-1:0] case_pick_1;
  wire [          CASES-1:0] case_turn_pass;

  genvar ready_case;
  generate
    for (ready_case = 0; ready_case < CASES; ready_case = ready_case + 1) begin : g_case
      wire ready_0 = ((ready_case & 1) != 0);
      wire ready_1 = ((ready_case & 2) != 0);
      wire taken_0 = m_grant_valid[0] && ready_0;
      wire taken_1 = m_grant_valid[1] && ready_1;
      wire want_0 = lane_want[0] && (!m_grant_valid[0] || ready_0);
      wire want_1 = lane_want[1] && (!m_grant_valid[1] || ready_1);

      // Banks of the other lane's link writes still to come
      wire [NUM_BANKS-1:0] writes_0 = granted_bank_0 | (taken_0 ? {NUM_BANKS{1'b0}} : pending_bank_0);
      wire [NUM_BANKS-1:0] writes_1 = granted_bank_1 | (taken_1 ? {NUM_BANKS{1'b0}} : pending_bank_1);
      wire [NUM_BANKS-1:0] eligible_0 = offer_valid & ~({NUM_BANKS{lane_live[0]}} & writes_1);
      wire [NUM_BANKS-1:0] eligible_1 = offer_valid & ~({NUM_BANKS{lane_live[1]}} & writes_0);

      // First and second choice of each lane
      wire [NUM_BANKS-1:0] first_0 = lowest(eligible_0);
      wire [NUM_BANKS-1:0] second_0 = lowest(eligible_0 & ~first_0);
      wire [NUM_BANKS-1:0] first_1 = reversed(lowest(reversed(eligible_1)));
      wire [NUM_BANKS-1:0] second_1 = reversed(lowest(reversed(eligible_1 & ~first_1)));

      // The lane without the turn falls back to its second choice
      wire [NUM_BANKS-1:0] lead_0 = want_0 ? first_0 : {NUM_BANKS{1'b0}};
      wire [NUM_BANKS-1:0] lead_1 = want_1 ? first_1 : {NUM_BANKS{1'b0}};
      wire [NUM_BANKS-1:0] trail_0 = !want_0 ? {NUM_BANKS{1'b0}} :
                                     ((first_0 & lead_1) != 0) ? second_0 : first_0;
      wire [NUM_BANKS-1:0] trail_1 = !want_1 ? {NUM_BANKS{1'b0}} :
                                     ((first_1 & lead_0) != 0) ? second_1 : first_1;

      assign case_pick_0[ready_case*NUM_BANKS+:NUM_BANKS] = turn_reg ? trail_0 : lead_0;
      assign case_pick_1[ready_case*NUM_BANKS+:NUM_BANKS] = turn_reg ? lead_1 : trail_1;
      assign case_turn_pass[ready_case] =
          turn_reg ? ((lead_1 != 0) && want_0 && (trail_0 == 0)) :
                     ((lead_0 != 0) && want_1 && (trail_1 == 0));
    end
  endgenerate

  wire    [    LANES-1:0] ready_select = m_grant_ready;
  wire    [NUM_BANKS-1:0] pick_0 = case_pick_0[ready_select*NUM_BANKS+:NUM_BANKS];
  wire    [NUM_BANKS-1:0] pick_1 = case_pick_1[ready_select*NUM_BANKS+:NUM_BANKS];
  wire                    turn_pass = case_turn_pass[ready_select];

  // Pointer of the picked bank
  reg     [  INDEX_W-1:0] pick_index_0;
  reg     [  INDEX_W-1:0] pick_index_1;
  reg     [   BANK_W-1:0] pick_bank_0;
  reg     [   BANK_W-1:0] pick_bank_1;

  integer                 bank_index;
  always @(*) begin
    pick_index_0 = {INDEX_W{1'b0}};
    pick_index_1 = {INDEX_W{1'b0}};
    pick_bank_0  = {BANK_W{1'b0}};
    pick_bank_1  = {BANK_W{1'b0}};
    for (bank_index = 0; bank_index < NUM_BANKS; bank_index = bank_index + 1) begin
      pick_index_0 = pick_index_0 |
          ({INDEX_W{pick_0[bank_index]}} & offer_index[bank_index*INDEX_W+:INDEX_W]);
      pick_index_1 = pick_index_1 |
          ({INDEX_W{pick_1[bank_index]}} & offer_index[bank_index*INDEX_W+:INDEX_W]);
      pick_bank_0 = pick_bank_0 | ({BANK_W{pick_0[bank_index]}} & bank_index[BANK_W-1:0]);
      pick_bank_1 = pick_bank_1 | ({BANK_W{pick_1[bank_index]}} & bank_index[BANK_W-1:0]);
    end
  end

  assign lane_grant[0]             = (pick_0 != {NUM_BANKS{1'b0}});
  assign lane_grant[1]             = (pick_1 != {NUM_BANKS{1'b0}});
  assign lane_cell[0+:CELL_W]      = {pick_index_0, pick_bank_0};
  assign lane_cell[CELL_W+:CELL_W] = {pick_index_1, pick_bank_1};
  assign bank_pop                  = pick_0 | pick_1;

  always @(posedge clk) begin
    if (!rst_n) turn_reg <= 1'b0;
    else if (turn_pass) turn_reg <= !turn_reg;
  end

  // ---------------------------------------------------------------------------
  // Grant engines
  // ---------------------------------------------------------------------------
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      ick_grant_engine #(
          .NUM_PORTS    (NUM_PORTS),
          .NUM_CLASSES  (NUM_CLASSES),
          .NUM_CELLS    (NUM_CELLS),
          .MAX_PKT_CELLS(MAX_PKT_CELLS),
          .DESC_PER_POOL(DESC_PER_POOL)
      ) u_engine (
          .clk               (clk),
          .rst_n             (rst_n),
          .rec_valid         (rec_valid[lane]),
          .rec_tag           (rec_tag[lane*TAG_W+:TAG_W]),
          .rec_length        (rec_length[lane*LEN_W+:LEN_W]),
          .rec_dest          (rec_dest[lane*NUM_PORTS+:NUM_PORTS]),
          .rec_class         (rec_class[lane*CLASS_W+:CLASS_W]),
          .rec_seq           (rec_seq[lane*NUM_PORTS*SEQ_W+:NUM_PORTS*SEQ_W]),
          .rec_charge        (rec_charge[lane]),
          .rec_group         (rec_group[lane*GROUP_W+:GROUP_W]),
          .rec_copies        (rec_copies[lane*COPY_W+:COPY_W]),
          .rec_credit        (rec_credit[lane]),
          .alloc_want        (lane_want[lane]),
          .alloc_live        (lane_live[lane]),
          .alloc_pending_bank(lane_pending_bank[lane*NUM_BANKS+:NUM_BANKS]),
          .alloc_granted_bank(lane_granted_bank[lane*NUM_BANKS+:NUM_BANKS]),
          .alloc_grant       (lane_grant[lane]),
          .alloc_cell        (lane_cell[lane*CELL_W+:CELL_W]),
          .grant_taken       (lane_taken[lane]),
          .m_grant_valid     (m_grant_valid[lane]),
          .m_grant_ready     (m_grant_ready[lane]),
          .m_grant_tag       (m_grant_tag[lane*TAG_W+:TAG_W]),
          .m_grant_cell      (m_grant_cell[lane*CELL_W+:CELL_W]),
          .m_grant_first     (m_grant_first[lane]),
          .m_grant_last      (m_grant_last[lane]),
          .lnk_wr_valid      (lnk_wr_valid[lane]),
          .lnk_wr_addr       (lnk_wr_addr[lane*CELL_W+:CELL_W]),
          .lnk_wr_data       (lnk_wr_data[lane*CELL_W+:CELL_W]),
          .cmp_valid         (cmp_valid[lane]),
          .cmp_ready         (cmp_ready[lane]),
          .cmp_first_cell    (cmp_first_cell[lane*CELL_W+:CELL_W]),
          .cmp_length        (cmp_length[lane*LEN_W+:LEN_W]),
          .cmp_dest          (cmp_dest[lane*NUM_PORTS+:NUM_PORTS]),
          .cmp_class         (cmp_class[lane*CLASS_W+:CLASS_W]),
          .cmp_seq           (cmp_seq[lane*NUM_PORTS*SEQ_W+:NUM_PORTS*SEQ_W]),
          .cmp_charge        (cmp_charge[lane]),
          .cmp_group         (cmp_group[lane*GROUP_W+:GROUP_W]),
          .cmp_copies        (cmp_copies[lane*COPY_W+:COPY_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Free count and initialization
  // ---------------------------------------------------------------------------
  reg  [COUNT_W-1:0] free_count_reg;
  reg                init_done_reg;

  wire [        1:0] released = {1'b0, release_valid[0]} + {1'b0, release_valid[1]};
  wire [        1:0] granted = {1'b0, lane_taken[0]} + {1'b0, lane_taken[1]};

  always @(posedge clk) begin
    if (!rst_n) begin
      free_count_reg <= NUM_CELLS[COUNT_W-1:0];
      init_done_reg  <= 1'b0;
    end else begin
      free_count_reg <= free_count_reg + {{(COUNT_W - 2) {1'b0}}, released} -
                        {{(COUNT_W - 2) {1'b0}}, granted};
      init_done_reg <= 1'b1;
    end
  end

  assign obs_free_cells = free_count_reg;
  assign init_done      = init_done_reg;

  // Pointers held by the banks and the grant registers, for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COUNT_W-1:0] held_cells =
      {{(COUNT_W - INDEX_W - 1) {1'b0}}, bank_level[0*(INDEX_W+1)+:INDEX_W+1]} +
      {{(COUNT_W - INDEX_W - 1) {1'b0}}, bank_level[1*(INDEX_W+1)+:INDEX_W+1]} +
      {{(COUNT_W - INDEX_W - 1) {1'b0}}, bank_level[2*(INDEX_W+1)+:INDEX_W+1]} +
      {{(COUNT_W - INDEX_W - 1) {1'b0}}, bank_level[3*(INDEX_W+1)+:INDEX_W+1]} +
      {{(COUNT_W - 1) {1'b0}}, m_grant_valid[0]} + {{(COUNT_W - 1) {1'b0}}, m_grant_valid[1]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
