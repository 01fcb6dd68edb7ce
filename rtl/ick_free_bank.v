// =============================================================================
// ick_free_bank.v : one bank of free cell pointers
// =============================================================================
`include "ick_defs.vh"

module ick_free_bank #(
    `include "ick_params.vh"
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire [                `ICK_LANES-1:0] push_valid,
    input  wire [`ICK_LANES*(CELL_W-BANK_W)-1:0] push_index,
    output wire                                  offer_valid,
    output wire [             CELL_W-BANK_W-1:0] offer_index,
    input  wire                                  pop,
    output wire [               CELL_W-BANK_W:0] level
);

  localparam INDEX_W = CELL_W - BANK_W;
  localparam BANK_CELLS = NUM_CELLS / NUM_BANKS;
  localparam PAIRS = BANK_CELLS / 2;
  localparam PAIR_W = (PAIRS > 1) ? $clog2(PAIRS) : 1;
  localparam PAIR_DATA_W = 2 * INDEX_W;
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = 3;
  localparam SUM_W = INDEX_W + 4;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // Pointers never handed out since reset come from a counter, which replaces
  // an initialization sweep of the pair RAM.
  reg  [      INDEX_W:0] fresh_reg;
  reg  [      INDEX_W:0] fresh_next;
  reg                    hold_valid_reg;
  reg                    hold_valid_next;
  reg  [    INDEX_W-1:0] hold_index_reg;
  reg  [    INDEX_W-1:0] hold_index_next;
  reg  [     PAIR_W-1:0] wr_ptr_reg;
  reg  [     PAIR_W-1:0] rd_ptr_reg;
  reg  [       PAIR_W:0] stored_reg;
  reg  [       PAIR_W:0] stored_next;
  reg                    read_pending_reg;
  reg  [    INDEX_W-1:0] out_index_reg                                    [0:OUT_DEPTH-1];
  reg  [    INDEX_W-1:0] out_index_next                                   [0:OUT_DEPTH-1];
  reg  [OUT_COUNT_W-1:0] out_count_reg;
  reg  [OUT_COUNT_W-1:0] out_count_next;

  wire [    INDEX_W-1:0] push_index_0 = push_index[0+:INDEX_W];
  wire [    INDEX_W-1:0] push_index_1 = push_index[INDEX_W+:INDEX_W];
  wire [PAIR_DATA_W-1:0] ram_rd_data;

  // ---------------------------------------------------------------------------
  // Offer
  // ---------------------------------------------------------------------------
  // The held pointer is not offered in a cycle where a single release pairs
  // with it, so the RAM write never waits for the pop.
  wire                   push_both = &push_valid;
  wire                   push_one = ^push_valid;
  wire                   fresh_left = !fresh_reg[INDEX_W];
  wire                   out_any = (out_count_reg != {OUT_COUNT_W{1'b0}});
  wire                   hold_offer = hold_valid_reg && !push_one;
  wire                   take_fresh = pop && fresh_left;
  wire                   take_out = pop && !fresh_left && out_any;
  wire                   take_hold = pop && !fresh_left && !out_any;

  assign offer_valid = fresh_left || out_any || hold_offer;
  assign offer_index = fresh_left ? fresh_reg[INDEX_W-1:0] :
                       out_any ? out_index_reg[0] : hold_index_reg;

  // ---------------------------------------------------------------------------
  // Pairing of released pointers
  // ---------------------------------------------------------------------------
  // Two releases in one cycle are written as one pair. A single release pairs
  // with the held pointer, or is held itself until a partner arrives.
  wire [INDEX_W-1:0] push_single = push_valid[0] ? push_index_0 : push_index_1;
  wire ram_wr_en = push_both || (push_one && hold_valid_reg);
  wire [PAIR_DATA_W-1:0] ram_wr_data = push_both ? {push_index_1, push_index_0} :
                                       {push_single, hold_index_reg};

  always @(*) begin
    hold_valid_next = hold_valid_reg && !take_hold;
    hold_index_next = hold_index_reg;
    if (push_one) begin
      hold_valid_next = !hold_valid_reg;
      if (!hold_valid_reg) hold_index_next = push_single;
    end
  end

  // ---------------------------------------------------------------------------
  // Prefetch from the pair RAM
  // ---------------------------------------------------------------------------
  // The read is issued on registered occupancy only, so it does not wait for
  // this cycle's pop. Four entries still sustain one pop per cycle.
  wire read_room = read_pending_reg ? (out_count_reg == 0) : (out_count_reg <= 2);
  wire ram_rd_en = (stored_reg != {(PAIR_W + 1) {1'b0}}) && read_room;
  wire [OUT_COUNT_W-1:0] out_base = out_count_reg - {{(OUT_COUNT_W - 1) {1'b0}}, take_out};
  wire [OUT_COUNT_W-1:0] out_base_high = out_base + 1'b1;

  integer slot;
  always @(*) begin
    for (slot = 0; slot < OUT_DEPTH; slot = slot + 1) begin
      if (take_out && (slot < OUT_DEPTH - 1)) out_index_next[slot] = out_index_reg[slot+1];
      else out_index_next[slot] = out_index_reg[slot];
      if (read_pending_reg && (slot[OUT_COUNT_W-1:0] == out_base)) begin
        out_index_next[slot] = ram_rd_data[0+:INDEX_W];
      end
      if (read_pending_reg && (slot[OUT_COUNT_W-1:0] == out_base_high)) begin
        out_index_next[slot] = ram_rd_data[INDEX_W+:INDEX_W];
      end
    end
    out_count_next = out_base + (read_pending_reg ? 3'd2 : 3'd0);
  end

  always @(*) begin
    stored_next = stored_reg;
    if (ram_wr_en && !ram_rd_en) stored_next = stored_reg + 1'b1;
    if (!ram_wr_en && ram_rd_en) stored_next = stored_reg - 1'b1;
    fresh_next = fresh_reg + {{INDEX_W{1'b0}}, take_fresh};
  end

  ick_ram_1r1w #(
      .DEPTH(PAIRS),
      .WIDTH(PAIR_DATA_W)
  ) u_pairs (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(wr_ptr_reg),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_rd_data)
  );

  // Pair pointers wrap at the bank depth, which is one pair at the smallest size
  wire [PAIR_W-1:0] wr_ptr_next = (PAIRS > 1) ? wr_ptr_reg + {{(PAIR_W - 1) {1'b0}}, ram_wr_en} :
                                  {PAIR_W{1'b0}};
  wire [PAIR_W-1:0] rd_ptr_next = (PAIRS > 1) ? rd_ptr_reg + {{(PAIR_W - 1) {1'b0}}, ram_rd_en} :
                                  {PAIR_W{1'b0}};

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg        <= {(INDEX_W + 1) {1'b0}};
      hold_valid_reg   <= 1'b0;
      wr_ptr_reg       <= {PAIR_W{1'b0}};
      rd_ptr_reg       <= {PAIR_W{1'b0}};
      stored_reg       <= {(PAIR_W + 1) {1'b0}};
      read_pending_reg <= 1'b0;
      out_count_reg    <= {OUT_COUNT_W{1'b0}};
    end else begin
      fresh_reg        <= fresh_next;
      hold_valid_reg   <= hold_valid_next;
      wr_ptr_reg       <= wr_ptr_next;
      rd_ptr_reg       <= rd_ptr_next;
      stored_reg       <= stored_next;
      read_pending_reg <= ram_rd_en;
      out_count_reg    <= out_count_next;
    end
  end

  integer entry;
  always @(posedge clk) begin
    hold_index_reg <= hold_index_next;
    for (entry = 0; entry < OUT_DEPTH; entry = entry + 1) begin
      out_index_reg[entry] <= out_index_next[entry];
    end
  end

  // ---------------------------------------------------------------------------
  // Pointers held by the bank
  // ---------------------------------------------------------------------------
  // Summed wider than the level so that the smallest sizes add without loss
  wire [SUM_W-1:0] fresh_free = {
    {(SUM_W - INDEX_W - 1) {1'b0}}, {1'b1, {INDEX_W{1'b0}}} - fresh_reg
  };
  wire [SUM_W-1:0] stored_free = {{(SUM_W - PAIR_W - 2) {1'b0}}, stored_reg, 1'b0};
  wire [SUM_W-1:0] out_free = {{(SUM_W - OUT_COUNT_W) {1'b0}}, out_count_reg};
  wire [SUM_W-1:0] pending_free = {{(SUM_W - 2) {1'b0}}, read_pending_reg, 1'b0};
  wire [SUM_W-1:0] level_sum = fresh_free + stored_free + out_free + pending_free +
                               {{(SUM_W - 1) {1'b0}}, hold_valid_reg};

  assign level = level_sum[INDEX_W:0];

  // verilator lint_off UNUSEDSIGNAL
  // A bank never holds more than its own cells, so the top bits stay zero
  wire unused_level = |level_sum[SUM_W-1:INDEX_W+1];
  // verilator lint_on UNUSEDSIGNAL

endmodule
