// =============================================================================
// ick_queue_link_mem.v : cell link memory in four banks
// =============================================================================
`include "ick_defs.vh"

module ick_queue_link_mem #(
    `include "ick_params.vh"
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [       `ICK_LANES-1:0] lnk_wr_valid,
    input  wire [`ICK_LANES*CELL_W-1:0] lnk_wr_addr,
    input  wire [`ICK_LANES*CELL_W-1:0] lnk_wr_data,
    input  wire [        NUM_BANKS-1:0] lnk_rd_en,
    // The bank bits of a read address always equal its bank, so only the
    // checker reads them.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ NUM_BANKS*CELL_W-1:0] lnk_rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [ NUM_BANKS*CELL_W-1:0] lnk_rd_data
);

  localparam BANK_DEPTH = NUM_CELLS / NUM_BANKS;
  localparam ROW_W = CELL_W - BANK_W;

  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      wire write_lane0 = lnk_wr_valid[0] && (lnk_wr_addr[0+:BANK_W] == bank);
      wire write_lane1 = lnk_wr_valid[1] && (lnk_wr_addr[CELL_W+:BANK_W] == bank);
      wire wr_en = write_lane0 || write_lane1;
      wire [ ROW_W-1:0] wr_row = write_lane0 ? lnk_wr_addr[BANK_W+:ROW_W] :
          lnk_wr_addr[CELL_W+BANK_W+:ROW_W];
      wire [CELL_W-1:0] wr_data = write_lane0 ? lnk_wr_data[0+:CELL_W] : lnk_wr_data[CELL_W+:CELL_W];
      wire [ROW_W-1:0] rd_row = lnk_rd_addr[bank*CELL_W+BANK_W+:ROW_W];
      wire [CELL_W-1:0] ram_data;

      // Forward a link written in the cycle it is read, because the RAM
      // returns undefined data for that collision.
      reg bypass_reg;
      reg [CELL_W-1:0] bypass_data_reg;

      always @(posedge clk) begin
        if (!rst_n) bypass_reg <= 1'b0;
        else if (lnk_rd_en[bank]) bypass_reg <= wr_en && (wr_row == rd_row);
      end

      always @(posedge clk) begin
        if (lnk_rd_en[bank]) bypass_data_reg <= wr_data;
      end

      ick_ram_1r1w #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(CELL_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_row),
          .wr_data(wr_data),
          .rd_en  (lnk_rd_en[bank]),
          .rd_addr(rd_row),
          .rd_data(ram_data)
      );

      assign lnk_rd_data[bank*CELL_W+:CELL_W] = bypass_reg ? bypass_data_reg : ram_data;
    end
  endgenerate

endmodule
