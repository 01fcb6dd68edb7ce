// =============================================================================
// ick_fab_registers_counter.v : one 32-bit event counter with clear
// =============================================================================
module ick_fab_registers_counter #(
    parameter INC_W     = 2,
    parameter COUNTER_W = 32
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [    INC_W-1:0] increment,
    input  wire                 clear,
    output wire [COUNTER_W-1:0] count
);

  reg  [    INC_W-1:0] increment_reg;
  reg  [COUNTER_W-1:0] count_reg;

  // The increment is registered before the add, so an event is in the count
  // from the second cycle after it is presented. A clear drops the count but
  // keeps the increment in flight, the event of the cycle in which the
  // clearing access was served. The clear selects after the adder to keep it
  // off the carry path.
  wire [COUNTER_W-1:0] increment_wide = {{(COUNTER_W - INC_W) {1'b0}}, increment_reg};
  wire [COUNTER_W-1:0] sum = count_reg + increment_wide;

  always @(posedge clk) begin
    if (!rst_n) begin
      increment_reg <= {INC_W{1'b0}};
      count_reg     <= {COUNTER_W{1'b0}};
    end else begin
      increment_reg <= increment;
      count_reg     <= clear ? increment_wide : sum;
    end
  end

  assign count = count_reg;

endmodule
