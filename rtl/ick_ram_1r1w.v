// =============================================================================
// ick_ram_1r1w.v : one-read one-write synchronous RAM wrapper
// =============================================================================
// Read data appears in the cycle after rd_en and holds until the next read.
// A read of the address written in the same cycle returns undefined data, so
// callers forward such collisions themselves.
module ick_ram_1r1w #(
    parameter DEPTH  = 128,
    parameter WIDTH  = 32,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  localparam MACRO_DEPTH = 64;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_ADDR_W = 6;
  localparam FLOP_BITS = 4096;
  localparam GROUP_MACROS = 16;

`ifdef ICK_USE_MACROS
  localparam USE_MACROS = (DEPTH * WIDTH > FLOP_BITS);
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS) begin : g_macro
      // -----------------------------------------------------------------------
      // Geometry
      // -----------------------------------------------------------------------
      // Entries of up to 32 bits are packed into one macro word, a power of
      // two of them, so that the slot is the low address bits.
      localparam SLOTS = (WIDTH <= 1) ? 64 : (WIDTH <= 2) ? 32 : (WIDTH <= 4) ? 16 :
                         (WIDTH <= 8) ? 8 : (WIDTH <= 16) ? 4 : (WIDTH <= 32) ? 2 : 1;
      localparam SLOT_W = $clog2(SLOTS);
      localparam WORDS = (DEPTH + SLOTS - 1) / SLOTS;
      localparam ROWS = (WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam PAD_W = COLS * MACRO_WIDTH;
      localparam WORD_BITS = SLOTS * WIDTH;
      localparam FULL_W = ROW_W + MACRO_ADDR_W + SLOT_W;
      localparam GROUP_ROWS = (COLS < GROUP_MACROS) ? GROUP_MACROS / COLS : 1;
      localparam GROUPS = (ROWS + GROUP_ROWS - 1) / GROUP_ROWS;

      // Address fields
      wire [      FULL_W-1:0] wr_addr_full = {{(FULL_W - ADDR_W) {1'b0}}, wr_addr};
      wire [      FULL_W-1:0] rd_addr_full = {{(FULL_W - ADDR_W) {1'b0}}, rd_addr};
      wire [MACRO_ADDR_W-1:0] wr_index = wr_addr_full[SLOT_W+:MACRO_ADDR_W];
      wire [MACRO_ADDR_W-1:0] rd_index = rd_addr_full[SLOT_W+:MACRO_ADDR_W];
      wire [       ROW_W-1:0] wr_row = wr_addr_full[SLOT_W+MACRO_ADDR_W+:ROW_W];
      wire [       ROW_W-1:0] rd_row = rd_addr_full[SLOT_W+MACRO_ADDR_W+:ROW_W];

      // -----------------------------------------------------------------------
      // Write word and mask
      // -----------------------------------------------------------------------
      wire [   WORD_BITS-1:0] wr_word_data;
      wire [   WORD_BITS-1:0] wr_word_mask;
      wire [       SLOTS-1:0] rd_slot_hot;

      if (SLOTS > 1) begin : g_packed
        wire [SLOT_W-1:0] wr_slot = wr_addr_full[SLOT_W-1:0];
        wire [SLOT_W-1:0] rd_slot = rd_addr_full[SLOT_W-1:0];

        genvar slot;
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
          assign wr_word_data[slot*WIDTH+:WIDTH] = wr_data;
          assign wr_word_mask[slot*WIDTH+:WIDTH] = {WIDTH{wr_slot == slot}};
          assign rd_slot_hot[slot] = (rd_slot == slot);
        end
      end else begin : g_unpacked
        assign wr_word_data = wr_data;
        assign wr_word_mask = {WORD_BITS{1'b1}};
        assign rd_slot_hot  = 1'b1;
      end

      // -----------------------------------------------------------------------
      // Macro groups
      // -----------------------------------------------------------------------
      // The write is registered once per group of at most GROUP_MACROS macros
      // to bound the fanout onto the macro pins, so it reaches the macros one
      // cycle late. The copies are kept apart from each other in synthesis.
      wire [ROWS*PAD_W-1:0] row_data;
      wire [      ROWS-1:0] wr_row_hot;
      wire [      ROWS-1:0] rd_row_hot;
      reg  [      ROWS-1:0] wr_en_reg;

      genvar row;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row_decode
        assign wr_row_hot[row] = wr_en && (wr_row == row);
        assign rd_row_hot[row] = (rd_row == row);
      end

      always @(posedge clk) begin
        wr_en_reg <= wr_row_hot;
      end

      genvar group;
      genvar member;
      genvar col;
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        (* keep *) reg [MACRO_ADDR_W-1:0] wr_index_reg;
        (* keep *) reg [   WORD_BITS-1:0] wr_data_reg;

        wire [PAD_W-1:0] wr_pin_data;
        wire [PAD_W-1:0] wr_pin_mask;

        always @(posedge clk) begin
          wr_index_reg <= wr_index;
          wr_data_reg  <= wr_word_data;
        end

        if (SLOTS > 1) begin : g_mask
          (* keep *) reg [WORD_BITS-1:0] wr_mask_reg;

          always @(posedge clk) begin
            wr_mask_reg <= wr_word_mask;
          end

          assign wr_pin_mask[WORD_BITS-1:0] = wr_mask_reg;
        end else begin : g_full_mask
          assign wr_pin_mask[WORD_BITS-1:0] = wr_word_mask;
        end

        assign wr_pin_data[WORD_BITS-1:0] = wr_data_reg;
        if (PAD_W > WORD_BITS) begin : g_spare_bits
          assign wr_pin_data[PAD_W-1:WORD_BITS] = {(PAD_W - WORD_BITS) {1'b0}};
          assign wr_pin_mask[PAD_W-1:WORD_BITS] = {(PAD_W - WORD_BITS) {1'b0}};
        end

        for (member = 0; member < GROUP_ROWS; member = member + 1) begin : g_member
          localparam ROW = group * GROUP_ROWS + member;

          if (ROW < ROWS) begin : g_row
            for (col = 0; col < COLS; col = col + 1) begin : g_col
              fakeregfile_64x64 u_macro (
                  .wclk     (clk),
                  .wen_in   (wr_en_reg[ROW]),
                  .waddr_in (wr_index_reg),
                  .wdata_in (wr_pin_data[col*MACRO_WIDTH+:MACRO_WIDTH]),
                  .wmask_in (wr_pin_mask[col*MACRO_WIDTH+:MACRO_WIDTH]),
                  .rclk     (clk),
                  .ren_in   (rd_en && rd_row_hot[ROW]),
                  .raddr_in (rd_index),
                  .rdata_out(row_data[ROW*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH])
              );
            end

            if (PAD_W > WORD_BITS) begin : g_spare_read
              wire unused_bits = |row_data[ROW*PAD_W+WORD_BITS+:PAD_W-WORD_BITS];
            end
          end
        end
      end

      // -----------------------------------------------------------------------
      // Read select
      // -----------------------------------------------------------------------
      // Row and slot selects are registered one-hot with the read, so the
      // output is a plain AND-OR behind the macro outputs.
      reg  [     ROWS-1:0] rd_row_reg;
      reg  [    SLOTS-1:0] rd_slot_reg;
      wire [WORD_BITS-1:0] rd_word;
      wire [    WIDTH-1:0] rd_entry;

      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_reg  <= rd_row_hot;
          rd_slot_reg <= rd_slot_hot;
        end
      end

      genvar bit_index;
      genvar lane;
      for (bit_index = 0; bit_index < WORD_BITS; bit_index = bit_index + 1) begin : g_word_bit
        wire [ROWS-1:0] column;
        for (row = 0; row < ROWS; row = row + 1) begin : g_row_bit
          assign column[row] = row_data[row*PAD_W+bit_index];
        end
        assign rd_word[bit_index] = |(column & rd_row_reg);
      end

      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_entry_bit
        wire [SLOTS-1:0] slot_bits;
        for (lane = 0; lane < SLOTS; lane = lane + 1) begin : g_slot_bit
          assign slot_bits[lane] = rd_word[lane*WIDTH+bit_index];
        end
        assign rd_entry[bit_index] = |(slot_bits & rd_slot_reg);
      end

      // -----------------------------------------------------------------------
      // Write forwarding
      // -----------------------------------------------------------------------
      // A read of the entry whose write is landing in the macros returns X
      // under the write mask there, so it takes the pending data instead.
      reg              pending_valid_reg;
      reg [ADDR_W-1:0] pending_addr_reg;
      reg [ WIDTH-1:0] pending_data_reg;
      reg              forward_reg;
      reg [ WIDTH-1:0] forward_data_reg;

      always @(posedge clk) begin
        pending_valid_reg <= wr_en;
        pending_addr_reg  <= wr_addr;
        pending_data_reg  <= wr_data;
      end

      always @(posedge clk) begin
        if (rd_en) begin
          forward_reg      <= pending_valid_reg && (pending_addr_reg == rd_addr);
          forward_data_reg <= pending_data_reg;
        end
      end

      wire [WIDTH-1:0] rd_result = forward_reg ? forward_data_reg : rd_entry;

`ifndef SYNTHESIS
      // The macros would return the old data here. X keeps a caller's missing
      // forward visible in simulation, as the flop array does.
      reg collision_reg;

      always @(posedge clk) begin
        if (rd_en) collision_reg <= wr_en && (wr_addr == rd_addr);
      end

      assign rd_data = collision_reg ? {WIDTH{1'bx}} : rd_result;
`else
      assign rd_data = rd_result;
`endif
    end else begin : g_flops
      // -----------------------------------------------------------------------
      // Behavioural array
      // -----------------------------------------------------------------------
      reg [WIDTH-1:0] mem         [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) mem[wr_addr] <= wr_data;
      end

      always @(posedge clk) begin
        if (rd_en) begin
`ifndef SYNTHESIS
          if (wr_en && (wr_addr == rd_addr)) rd_data_reg <= {WIDTH{1'bx}};
          else rd_data_reg <= mem[rd_addr];
`else
          rd_data_reg <= mem[rd_addr];
`endif
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
