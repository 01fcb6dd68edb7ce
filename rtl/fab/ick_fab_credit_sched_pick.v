// =============================================================================
// ick_fab_credit_sched_pick.v : round-robin pick among the sources
// =============================================================================
`include "ick_fab_defs.vh"

module ick_fab_credit_sched_pick #(
    `include "ick_fab_params.vh"
) (
    input  wire [NUM_NODES-1:0] request,
    input  wire [   NODE_W-1:0] pointer,
    output reg                  found,
    output reg  [   NODE_W-1:0] index
);

  integer                 source;

  // Requests at or after the pointer come first, then the wrapped ones
  reg     [NUM_NODES-1:0] upper;
  reg                     upper_found;
  reg     [   NODE_W-1:0] upper_index;
  reg     [   NODE_W-1:0] lower_index;

  always @* begin
    for (source = 0; source < NUM_NODES; source = source + 1) begin
      upper[source] = request[source] && (source >= pointer);
    end
  end

  always @* begin
    upper_found = 1'b0;
    upper_index = {NODE_W{1'b0}};
    lower_index = {NODE_W{1'b0}};
    for (source = NUM_NODES - 1; source >= 0; source = source - 1) begin
      if (upper[source]) begin
        upper_found = 1'b1;
        upper_index = source[NODE_W-1:0];
      end
      if (request[source]) lower_index = source[NODE_W-1:0];
    end
    found = |request;
    index = upper_found ? upper_index : lower_index;
  end

endmodule
