// =============================================================================
// ick_fab_reorder_out.v : output queue of cell pairs and receive lanes
// =============================================================================
module ick_fab_reorder_out #(
    parameter NODE_W    = 5,
    parameter DATA_W    = 32,
    parameter OUT_DEPTH = 4,
    parameter COUNT_W   = 3
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [         1:0] push_valid,
    input  wire [2*NODE_W-1:0] push_src,
    input  wire [         1:0] push_eop,
    input  wire [2*DATA_W-1:0] push_data,
    output wire [ COUNT_W-1:0] count,
    output wire [         1:0] m_rx_valid,
    input  wire [         1:0] m_rx_ready,
    output wire [2*NODE_W-1:0] m_rx_src,
    output wire [         1:0] m_rx_eop,
    output wire [2*DATA_W-1:0] m_rx_data,
    output wire [         1:0] taken
);

  localparam PTR_W = (OUT_DEPTH > 1) ? $clog2(OUT_DEPTH) : 1;
  localparam CELL_W = NODE_W + 1 + DATA_W;
  localparam PAIR_W = 2 * CELL_W;
  localparam [31:0] LAST = OUT_DEPTH - 1;

  // ---------------------------------------------------------------------------
  // Pair storage
  // ---------------------------------------------------------------------------
  reg  [       OUT_DEPTH-1:0] second_reg;
  reg  [OUT_DEPTH*PAIR_W-1:0] pair_reg;
  reg  [           PTR_W-1:0] wr_ptr_reg;
  reg  [           PTR_W-1:0] rd_ptr_reg;
  reg  [         COUNT_W-1:0] count_reg;
  reg  [                 1:0] taken_reg;

  wire [          PAIR_W-1:0] head = pair_reg[rd_ptr_reg*PAIR_W+:PAIR_W];
  wire                        head_second = second_reg[rd_ptr_reg];
  wire                        not_empty = (count_reg != {COUNT_W{1'b0}});
  wire                        push = push_valid[0];
  wire [                 1:0] handshake;
  wire                        pop;

  assign count = count_reg;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  assign m_rx_valid[0] = not_empty && !taken_reg[0];
  assign m_rx_valid[1] = not_empty && head_second && !taken_reg[1];
  assign m_rx_src = {head[CELL_W+:NODE_W], head[0+:NODE_W]};
  assign m_rx_eop = {head[CELL_W+NODE_W], head[NODE_W]};
  assign m_rx_data = {head[CELL_W+NODE_W+1+:DATA_W], head[NODE_W+1+:DATA_W]};
  assign handshake = m_rx_valid & m_rx_ready;
  assign taken = handshake;

  assign pop = not_empty && (taken_reg[0] || m_rx_ready[0])
               && (!head_second || taken_reg[1] || m_rx_ready[1]);

  // ---------------------------------------------------------------------------
  // Pointers and taken flags
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
      taken_reg  <= 2'b00;
      second_reg <= {OUT_DEPTH{1'b0}};
    end else begin
      if (push) second_reg[wr_ptr_reg] <= push_valid[1];
      if (push) wr_ptr_reg <= (wr_ptr_reg == LAST[PTR_W-1:0]) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      if (pop) rd_ptr_reg <= (rd_ptr_reg == LAST[PTR_W-1:0]) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
      taken_reg <= pop ? 2'b00 : (taken_reg | handshake);
    end
  end

  always @(posedge clk) begin
    if (push) begin
      pair_reg[wr_ptr_reg*PAIR_W+:PAIR_W] <= {
        push_data[DATA_W+:DATA_W],
        push_eop[1],
        push_src[NODE_W+:NODE_W],
        push_data[0+:DATA_W],
        push_eop[0],
        push_src[0+:NODE_W]
      };
    end
  end

endmodule
