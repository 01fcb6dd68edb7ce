// =============================================================================
// ick_fab_reorder_bank.v : one slot RAM bank with its write stash
// =============================================================================
module ick_fab_reorder_bank #(
    parameter ROW_W       = 11,
    parameter ENTRY_W     = 33,
    parameter STASH_DEPTH = 4,
    parameter COUNT_W     = 3
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [          1:0] push,
    input  wire [  2*ROW_W-1:0] push_row,
    input  wire [2*ENTRY_W-1:0] push_entry,
    output wire [  COUNT_W-1:0] count_next,
    input  wire                 rd_en_next,
    input  wire [    ROW_W-1:0] rd_row_next,
    output reg                  fwd_hit,
    output reg  [  ENTRY_W-1:0] fwd_entry,
    output reg  [  ENTRY_W-1:0] rd_entry
);

  // A part holds at most 512 rows, eight macros at the product entry width
  localparam MAX_PART_ROW_W = 9;
  localparam PART_ROW_W = (ROW_W > MAX_PART_ROW_W) ? MAX_PART_ROW_W : ROW_W;
  localparam PART_DEPTH = 1 << PART_ROW_W;
  localparam PARTS = 1 << (ROW_W - PART_ROW_W);
  localparam PART_W = (PARTS > 1) ? ROW_W - PART_ROW_W : 1;

  // ---------------------------------------------------------------------------
  // Stash, oldest entry first
  // ---------------------------------------------------------------------------
  reg  [        STASH_DEPTH-1:0] valid_reg;
  reg  [  STASH_DEPTH*ROW_W-1:0] row_reg;
  reg  [STASH_DEPTH*ENTRY_W-1:0] entry_reg;
  reg  [            COUNT_W-1:0] count_reg;

  wire                           pop = valid_reg[0];
  wire [            COUNT_W-1:0] kept = count_reg - {{(COUNT_W - 1) {1'b0}}, pop};
  wire [            COUNT_W-1:0] second = kept + {{(COUNT_W - 1) {1'b0}}, push[0]};

  assign count_next = kept + {{(COUNT_W - 1) {1'b0}}, push[0]} + {{(COUNT_W - 1) {1'b0}}, push[1]};

  integer entry;
  integer place;
  integer probe;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {STASH_DEPTH{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      for (entry = 0; entry < STASH_DEPTH; entry = entry + 1) begin
        if (push[0] && (kept == entry[COUNT_W-1:0])) begin
          valid_reg[entry] <= 1'b1;
        end else if (push[1] && (second == entry[COUNT_W-1:0])) begin
          valid_reg[entry] <= 1'b1;
        end else if (pop) begin
          valid_reg[entry] <= (entry + 1 < STASH_DEPTH) ? valid_reg[(entry+1)%STASH_DEPTH] : 1'b0;
        end
      end
      count_reg <= count_next;
    end
  end

  always @(posedge clk) begin
    for (place = 0; place < STASH_DEPTH; place = place + 1) begin
      if (push[0] && (kept == place[COUNT_W-1:0])) begin
        row_reg[place*ROW_W+:ROW_W]       <= push_row[0+:ROW_W];
        entry_reg[place*ENTRY_W+:ENTRY_W] <= push_entry[0+:ENTRY_W];
      end else if (push[1] && (second == place[COUNT_W-1:0])) begin
        row_reg[place*ROW_W+:ROW_W]       <= push_row[ROW_W+:ROW_W];
        entry_reg[place*ENTRY_W+:ENTRY_W] <= push_entry[ENTRY_W+:ENTRY_W];
      end else if (pop && (place + 1 < STASH_DEPTH)) begin
        row_reg[place*ROW_W+:ROW_W]       <= row_reg[((place+1)%STASH_DEPTH)*ROW_W+:ROW_W];
        entry_reg[place*ENTRY_W+:ENTRY_W] <= entry_reg[((place+1)%STASH_DEPTH)*ENTRY_W+:ENTRY_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read address
  // ---------------------------------------------------------------------------
  // The read address is registered once for the stash lookup and once per RAM
  // part, so that no copy drives more than one part's macros. The copies are
  // kept apart from each other in synthesis.
  (* keep *) reg             lookup_en_reg;
  (* keep *) reg [ROW_W-1:0] lookup_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_en_reg <= 1'b0;
    end else begin
      lookup_en_reg <= rd_en_next;
    end
  end

  always @(posedge clk) begin
    lookup_row_reg <= rd_row_next;
  end

  // ---------------------------------------------------------------------------
  // Forward lookup, newest match wins
  // ---------------------------------------------------------------------------
  // The entry written in this cycle still counts, because the RAM returns
  // undefined data for a read of the address it is writing.
  always @(posedge clk) begin
    if (lookup_en_reg) begin
      fwd_hit   <= 1'b0;
      fwd_entry <= entry_reg[0+:ENTRY_W];
      for (probe = 0; probe < STASH_DEPTH; probe = probe + 1) begin
        if (valid_reg[probe] && (row_reg[probe*ROW_W+:ROW_W] == lookup_row_reg)) begin
          fwd_hit   <= 1'b1;
          fwd_entry <= entry_reg[probe*ENTRY_W+:ENTRY_W];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank RAM in parts
  // ---------------------------------------------------------------------------
  wire [       PART_W-1:0] wr_part;
  wire [       PART_W-1:0] rd_part_next;
  wire [        PARTS-1:0] part_read;
  wire [PARTS*ENTRY_W-1:0] part_entry;
  reg  [        PARTS-1:0] part_sel_reg;

  generate
    if (PARTS > 1) begin : g_part_index
      assign wr_part      = row_reg[PART_ROW_W+:PART_W];
      assign rd_part_next = rd_row_next[PART_ROW_W+:PART_W];
    end else begin : g_one_part
      assign wr_part      = 1'b0;
      assign rd_part_next = 1'b0;
    end
  endgenerate

  genvar part;
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      localparam [PART_W-1:0] PART_INDEX = part;

      (* keep *) reg                  rd_en_reg;
      (* keep *) reg [PART_ROW_W-1:0] rd_row_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          rd_en_reg <= 1'b0;
        end else begin
          rd_en_reg <= rd_en_next && (rd_part_next == PART_INDEX);
        end
      end

      always @(posedge clk) begin
        rd_row_reg <= rd_row_next[PART_ROW_W-1:0];
      end

      assign part_read[part] = rd_en_reg;

      ick_ram_1r1w #(
          .DEPTH(PART_DEPTH),
          .WIDTH(ENTRY_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (pop && (wr_part == PART_INDEX)),
          .wr_addr(row_reg[0+:PART_ROW_W]),
          .wr_data(entry_reg[0+:ENTRY_W]),
          .rd_en  (rd_en_reg),
          .rd_addr(rd_row_reg),
          .rd_data(part_entry[part*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // Part of the last read
  always @(posedge clk) begin
    if (lookup_en_reg) begin
      part_sel_reg <= part_read;
    end
  end

  integer select;

  always @(*) begin
    rd_entry = {ENTRY_W{1'b0}};
    for (select = 0; select < PARTS; select = select + 1) begin
      rd_entry = rd_entry | (part_entry[select*ENTRY_W+:ENTRY_W] & {ENTRY_W{part_sel_reg[select]}});
    end
  end

endmodule
