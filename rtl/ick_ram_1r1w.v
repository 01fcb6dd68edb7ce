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

  localparam MACRO_DEPTH = 128;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_ADDR_W = 7;
  localparam FLOP_BITS = 4096;

`ifdef ICK_USE_MACROS
  localparam USE_MACROS = (DEPTH * WIDTH > FLOP_BITS);
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS) begin : g_macro
      // -----------------------------------------------------------------------
      // Tiled register-file macros
      // -----------------------------------------------------------------------
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam PAD_W = COLS * MACRO_WIDTH;

      localparam FULL_ADDR_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;

      wire [      PAD_W-1:0] wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
      wire [FULL_ADDR_W-1:0] wr_addr_full = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      wire [FULL_ADDR_W-1:0] rd_addr_full = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      localparam ROW_SLOTS = 1 << ROW_W;

      // Row slots past the last macro read as zero, so the output select
      // stays within the vector for any depth
      wire [ROW_SLOTS*PAD_W-1:0] row_data;
      wire [          ROW_W-1:0] wr_row;
      wire [          ROW_W-1:0] rd_row;
      reg  [          ROW_W-1:0] rd_row_reg;

      if (ROWS > 1) begin : g_rows
        assign wr_row = wr_addr_full[FULL_ADDR_W-1:MACRO_ADDR_W];
        assign rd_row = rd_addr_full[FULL_ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign wr_row = {ROW_W{1'b0}};
        assign rd_row = {ROW_W{1'b0}};
      end

      always @(posedge clk) begin
        if (rd_en) rd_row_reg <= rd_row;
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (wr_en && (wr_row == row)),
              .waddr_in (wr_addr_full[MACRO_ADDR_W-1:0]),
              .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (rd_en && (rd_row == row)),
              .raddr_in (rd_addr_full[MACRO_ADDR_W-1:0]),
              .rdata_out(row_data[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      if (ROW_SLOTS > ROWS) begin : g_spare_rows
        assign row_data[ROW_SLOTS*PAD_W-1:ROWS*PAD_W] = {((ROW_SLOTS - ROWS) * PAD_W) {1'b0}};
      end

      assign rd_data = row_data[rd_row_reg*PAD_W+:WIDTH];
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
