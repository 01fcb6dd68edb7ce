// =============================================================================
// ick_egress_remove_arb.v : shares the two removal lanes among the ports
// =============================================================================
`include "ick_defs.vh"

module ick_egress_remove_arb #(
    `include "ick_params.vh"
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [         NUM_PORTS-1:0] pick_valid,
    input  wire [ NUM_PORTS*CLASS_W-1:0] pick_class,
    output wire [         NUM_PORTS-1:0] pick_grant,
    output wire [        `ICK_LANES-1:0] rm_valid,
    output wire [`ICK_LANES*QUEUE_W-1:0] rm_queue,
    output wire [         NUM_PORTS-1:0] desc_valid,
    output wire [         NUM_PORTS-1:0] desc_lane
);

  localparam LANES = `ICK_LANES;

  integer                 port;

  // ===========================================================================
  // Two round-robin picks
  // ===========================================================================
  reg     [   PORT_W-1:0] pointer_reg;
  wire                    first_found;
  wire    [NUM_PORTS-1:0] first_grant;
  wire    [   PORT_W-1:0] first_port;
  wire                    second_found;
  wire    [NUM_PORTS-1:0] second_grant;
  wire    [   PORT_W-1:0] second_port;

  ick_egress_rr #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) u_first (
      .request(pick_valid),
      .pointer(pointer_reg),
      .found  (first_found),
      .grant  (first_grant),
      .index  (first_port)
  );

  ick_egress_rr #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) u_second (
      .request(pick_valid & ~first_grant),
      .pointer(pointer_reg),
      .found  (second_found),
      .grant  (second_grant),
      .index  (second_port)
  );

  assign pick_grant = first_grant | second_grant;

  reg [CLASS_W-1:0] first_class;
  reg [CLASS_W-1:0] second_class;

  always @* begin
    first_class  = {CLASS_W{1'b0}};
    second_class = {CLASS_W{1'b0}};
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      first_class  = first_class | ({CLASS_W{first_grant[port]}} & pick_class[port*CLASS_W+:CLASS_W]);
      second_class = second_class |
          ({CLASS_W{second_grant[port]}} & pick_class[port*CLASS_W+:CLASS_W]);
    end
  end

  // ===========================================================================
  // Removal lanes and descriptor return routing
  // ===========================================================================
  localparam [QUEUE_W-1:0] CLASSES = NUM_CLASSES[QUEUE_W-1:0];

  // Queue p x NUM_CLASSES + c, which is not {p, c} when there is one class
  function automatic [QUEUE_W-1:0] queue_of;
    input [PORT_W-1:0] port_index;
    input [CLASS_W-1:0] class_index;
    begin
      queue_of = {{(QUEUE_W - PORT_W) {1'b0}}, port_index} * CLASSES +
          {{(QUEUE_W - CLASS_W) {1'b0}}, class_index};
    end
  endfunction

  reg [    LANES-1:0] rm_valid_reg;
  reg [   PORT_W-1:0] rm_port_reg    [0:LANES-1];
  reg [  QUEUE_W-1:0] rm_queue_reg   [0:LANES-1];
  reg [NUM_PORTS-1:0] desc_valid_reg;
  reg [NUM_PORTS-1:0] desc_lane_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pointer_reg    <= {PORT_W{1'b0}};
      rm_valid_reg   <= {LANES{1'b0}};
      desc_valid_reg <= {NUM_PORTS{1'b0}};
      desc_lane_reg  <= {NUM_PORTS{1'b0}};
    end else begin
      if (second_found) pointer_reg <= second_port + 1'b1;
      else if (first_found) pointer_reg <= first_port + 1'b1;
      rm_valid_reg <= {second_found, first_found};

      for (port = 0; port < NUM_PORTS; port = port + 1) begin
        desc_valid_reg[port] <=
            (rm_valid_reg[0] && (rm_port_reg[0] == port[PORT_W-1:0])) ||
            (rm_valid_reg[1] && (rm_port_reg[1] == port[PORT_W-1:0]));
        desc_lane_reg[port] <= rm_valid_reg[1] && (rm_port_reg[1] == port[PORT_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin
    rm_port_reg[0]  <= first_port;
    rm_port_reg[1]  <= second_port;
    rm_queue_reg[0] <= queue_of(first_port, first_class);
    rm_queue_reg[1] <= queue_of(second_port, second_class);
  end

  assign rm_valid   = rm_valid_reg;
  assign rm_queue   = {rm_queue_reg[1], rm_queue_reg[0]};
  assign desc_valid = desc_valid_reg;
  assign desc_lane  = desc_lane_reg;

endmodule
