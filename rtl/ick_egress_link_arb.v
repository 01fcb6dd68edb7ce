// =============================================================================
// ick_egress_link_arb.v : per-bank arbiter for link memory reads
// =============================================================================
`include "ick_defs.vh"

module ick_egress_link_arb #(
    `include "ick_params.vh"
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [       NUM_PORTS-1:0] link_req,
    input  wire [NUM_PORTS*BANK_W-1:0] link_bank,
    input  wire [NUM_PORTS*CELL_W-1:0] link_cell,
    output wire [       NUM_PORTS-1:0] link_grant,
    output wire [       NUM_BANKS-1:0] lnk_rd_en,
    output wire [NUM_BANKS*CELL_W-1:0] lnk_rd_addr
);

  integer                           port;

  wire    [NUM_BANKS*NUM_PORTS-1:0] bank_grants;
  reg     [          NUM_PORTS-1:0] any_grant;

  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      reg  [NUM_PORTS-1:0] request;
      wire                 found;
      wire [NUM_PORTS-1:0] grant;
      wire [   PORT_W-1:0] index;
      reg  [   PORT_W-1:0] pointer_reg;
      reg                  rd_en_reg;
      reg  [   CELL_W-1:0] rd_addr_reg;
      reg  [   CELL_W-1:0] grant_cell;

      always @* begin
        for (port = 0; port < NUM_PORTS; port = port + 1) begin
          request[port] = link_req[port] && (link_bank[port*BANK_W+:BANK_W] == bank);
        end
      end

      ick_egress_rr #(
          .NUM_PORTS    (NUM_PORTS),
          .NUM_CLASSES  (NUM_CLASSES),
          .NUM_CELLS    (NUM_CELLS),
          .MAX_PKT_CELLS(MAX_PKT_CELLS),
          .DESC_PER_POOL(DESC_PER_POOL)
      ) u_rr (
          .request(request),
          .pointer(pointer_reg),
          .found  (found),
          .grant  (grant),
          .index  (index)
      );

      always @* begin
        grant_cell = {CELL_W{1'b0}};
        for (port = 0; port < NUM_PORTS; port = port + 1) begin
          grant_cell = grant_cell | ({CELL_W{grant[port]}} & link_cell[port*CELL_W+:CELL_W]);
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          pointer_reg <= {PORT_W{1'b0}};
          rd_en_reg   <= 1'b0;
        end else begin
          if (found) pointer_reg <= index + 1'b1;
          rd_en_reg <= found;
        end
      end

      always @(posedge clk) begin
        if (found) rd_addr_reg <= grant_cell;
      end

      assign bank_grants[bank*NUM_PORTS+:NUM_PORTS] = grant;
      assign lnk_rd_en[bank] = rd_en_reg;
      assign lnk_rd_addr[bank*CELL_W+:CELL_W] = rd_addr_reg;
    end
  endgenerate

  // A port asks one bank at a time, so the bank grants never overlap
  integer bank_index;

  always @* begin
    any_grant = {NUM_PORTS{1'b0}};
    for (bank_index = 0; bank_index < NUM_BANKS; bank_index = bank_index + 1) begin
      any_grant = any_grant | bank_grants[bank_index*NUM_PORTS+:NUM_PORTS];
    end
  end

  assign link_grant = any_grant;

endmodule
