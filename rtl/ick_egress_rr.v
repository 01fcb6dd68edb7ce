// =============================================================================
// ick_egress_rr.v : round-robin pick among the ports
// =============================================================================
`include "ick_defs.vh"

module ick_egress_rr #(
    `include "ick_params.vh"
) (
    input  wire [NUM_PORTS-1:0] request,
    input  wire [   PORT_W-1:0] pointer,
    output reg                  found,
    output reg  [NUM_PORTS-1:0] grant,
    output reg  [   PORT_W-1:0] index
);

  integer port;

  // Requests at or after the pointer come first, then the wrapped ones
  reg [2*NUM_PORTS-1:0] search;

  always @* begin
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      search[port]           = request[port] && (port >= pointer);
      search[NUM_PORTS+port] = request[port] && (port < pointer);
    end
  end

  always @* begin
    found = 1'b0;
    index = {PORT_W{1'b0}};
    for (port = 2 * NUM_PORTS - 1; port >= 0; port = port - 1) begin
      if (search[port]) begin
        found = 1'b1;
        index = port[PORT_W-1:0];
      end
    end
  end

  reg [2*NUM_PORTS-1:0] earlier;

  always @* begin
    earlier[0] = 1'b0;
    for (port = 1; port < 2 * NUM_PORTS; port = port + 1) begin
      earlier[port] = earlier[port-1] || search[port-1];
    end
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      grant[port] = (search[port] && !earlier[port]) ||
          (search[NUM_PORTS+port] && !earlier[NUM_PORTS+port]);
    end
  end

endmodule
