// =============================================================================
// ick_egress_deq_arb.v : picks up to two ports per cycle for dequeue
// =============================================================================
`include "ick_defs.vh"

module ick_egress_deq_arb #(
    `include "ick_params.vh"
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [         NUM_PORTS-1:0] head_valid,
    input  wire [  NUM_PORTS*CELL_W-1:0] head_cell,
    input  wire [         NUM_PORTS-1:0] head_sop,
    input  wire [         NUM_PORTS-1:0] head_eop,
    input  wire [ NUM_PORTS*CLASS_W-1:0] head_class,
    input  wire [  NUM_PORTS*COPY_W-1:0] head_copies,
    input  wire [         NUM_PORTS-1:0] head_charge,
    input  wire [ NUM_PORTS*GROUP_W-1:0] head_group,
    output wire [         NUM_PORTS-1:0] head_pop,
    output wire [        `ICK_LANES-1:0] m_deq_valid,
    output wire [ `ICK_LANES*PORT_W-1:0] m_deq_port,
    output wire [`ICK_LANES*CLASS_W-1:0] m_deq_class,
    output wire [ `ICK_LANES*CELL_W-1:0] m_deq_cell,
    output wire [        `ICK_LANES-1:0] m_deq_sop,
    output wire [        `ICK_LANES-1:0] m_deq_eop,
    output wire [ `ICK_LANES*COPY_W-1:0] deq_copies,
    output wire [        `ICK_LANES-1:0] deq_charge,
    output wire [`ICK_LANES*GROUP_W-1:0] deq_group
);

  localparam LANES = `ICK_LANES;
  localparam FIELD_W = CELL_W + 2 + CLASS_W + COPY_W + 1 + GROUP_W;

  integer                 port;

  // ===========================================================================
  // First and second port in round-robin order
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
      .request(head_valid),
      .pointer(pointer_reg),
      .found  (first_found),
      .grant  (first_grant),
      .index  (first_port)
  );

  // ---------------------------------------------------------------------------
  // Multicast bank conflicts between the heads
  // ---------------------------------------------------------------------------
  // Two multicast cells of one bank go together only when they are one cell.
  // The pairs are compared on the registered heads, in parallel with the first
  // pick, so only a 16-input AND-OR follows it.
  reg     [NUM_PORTS-1:0] multicast;
  reg     [NUM_PORTS-1:0] conflict         [0:NUM_PORTS-1];
  reg     [NUM_PORTS-1:0] first_compatible;
  integer                 other;

  always @* begin
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      multicast[port] = head_copies[port*COPY_W+:COPY_W] > 1;
    end
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      for (other = 0; other < NUM_PORTS; other = other + 1) begin
        conflict[port][other] = multicast[port] && multicast[other] &&
            (head_cell[port*CELL_W+:BANK_W] == head_cell[other*CELL_W+:BANK_W]) &&
            (head_cell[port*CELL_W+:CELL_W] != head_cell[other*CELL_W+:CELL_W]);
      end
    end
  end

  always @* begin
    first_compatible = {NUM_PORTS{1'b1}};
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      first_compatible = first_compatible & ~({NUM_PORTS{first_grant[port]}} & conflict[port]);
    end
  end

  ick_egress_rr #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) u_second (
      .request(head_valid & ~first_grant & first_compatible),
      .pointer(pointer_reg),
      .found  (second_found),
      .grant  (second_grant),
      .index  (second_port)
  );

  // ===========================================================================
  // Head fields of the two picks
  // ===========================================================================
  reg [FIELD_W-1:0] first_field;
  reg [FIELD_W-1:0] second_field;
  reg [FIELD_W-1:0] port_field;

  always @* begin
    first_field  = {FIELD_W{1'b0}};
    second_field = {FIELD_W{1'b0}};
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      port_field = {
        head_cell[port*CELL_W+:CELL_W],
        head_sop[port],
        head_eop[port],
        head_class[port*CLASS_W+:CLASS_W],
        head_copies[port*COPY_W+:COPY_W],
        head_charge[port],
        head_group[port*GROUP_W+:GROUP_W]
      };
      first_field = first_field | ({FIELD_W{first_grant[port]}} & port_field);
      second_field = second_field | ({FIELD_W{second_grant[port]}} & port_field);
    end
  end

  assign head_pop = first_grant | second_grant;

  // ===========================================================================
  // Registered dequeue lanes
  // ===========================================================================
  reg [  LANES-1:0] valid_reg;
  reg [ PORT_W-1:0] port_reg  [0:LANES-1];
  reg [FIELD_W-1:0] field_reg [0:LANES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      pointer_reg <= {PORT_W{1'b0}};
      valid_reg   <= {LANES{1'b0}};
    end else begin
      if (second_found) pointer_reg <= second_port + 1'b1;
      else if (first_found) pointer_reg <= first_port + 1'b1;
      valid_reg <= {second_found, first_found};
    end
  end

  always @(posedge clk) begin
    port_reg[0]  <= first_port;
    port_reg[1]  <= second_port;
    field_reg[0] <= first_field;
    field_reg[1] <= second_field;
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign m_deq_valid[lane] = valid_reg[lane];
      assign m_deq_port[lane*PORT_W+:PORT_W] = port_reg[lane];
      assign {
        m_deq_cell[lane*CELL_W+:CELL_W],
        m_deq_sop[lane],
        m_deq_eop[lane],
        m_deq_class[lane*CLASS_W+:CLASS_W],
        deq_copies[lane*COPY_W+:COPY_W],
        deq_charge[lane],
        deq_group[lane*GROUP_W+:GROUP_W]
      } = field_reg[lane];
    end
  endgenerate

endmodule
