// =============================================================================
// ick_fab_registers_counter_checker.sv : assertions bound into each counter
// =============================================================================
module ick_fab_registers_counter_checker #(
    parameter INC_W     = 2,
    parameter COUNTER_W = 32
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clear,
    input logic [COUNTER_W-1:0] count
);

  localparam [COUNTER_W-1:0] STEP_LIMIT = (1 << INC_W) - 1;

  // A counter only rises, by no more than one increment a cycle, except
  // through its clear
  property p_counter_step;
    @(posedge clk) disable iff (!rst_n) !clear |=> (count - $past(
        count
    )) <= STEP_LIMIT;
  endproperty
  a_counter_step :
  assert property (p_counter_step);

  property p_counter_clear;
    @(posedge clk) disable iff (!rst_n) clear |=> count <= STEP_LIMIT;
  endproperty
  a_counter_clear :
  assert property (p_counter_clear);

endmodule

bind ick_fab_registers_counter ick_fab_registers_counter_checker #(
    .INC_W    (INC_W),
    .COUNTER_W(COUNTER_W)
) u_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear),
    .count(count)
);
