// =============================================================================
// ick_multicast_fanout_formal.sv : multicast fan-out proof harness
// =============================================================================
`include "ick_defs.vh"

module ick_multicast_fanout_formal (
    input wire        clk,
    input wire        rst_n,
    input wire [ 1:0] cmp_valid,
    input wire [ 5:0] cmp_first_cell,
    input wire [ 3:0] cmp_length,
    input wire [ 3:0] cmp_dest,
    input wire [63:0] cmp_seq,
    input wire [ 1:0] cmp_charge,
    input wire [ 3:0] cmp_group,
    input wire [ 3:0] cmp_copies,
    input wire [ 1:0] app_ready
);

  // ---------------------------------------------------------------------------
  // Geometry under proof
  // ---------------------------------------------------------------------------
  localparam NUM_PORTS = 2;
  localparam NUM_CLASSES = 1;
  localparam NUM_CELLS = 8;
  localparam MAX_PKT_CELLS = 3;
  localparam CELL_W = 3;
  localparam LEN_W = 2;
  localparam COPY_W = 2;
  localparam QUEUE_W = 2;
  localparam GROUP_W = 2;
  localparam SEQ_W = `ICK_SEQ_W;
  localparam L = `ICK_LANES;
  localparam CMP_W = CELL_W + LEN_W + NUM_PORTS + NUM_PORTS * SEQ_W + 1 + GROUP_W + COPY_W;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  // No cell is dequeued, so only the completion and append side moves. The
  // fan-out checker is bound into the unit by its own file.
  wire                 init_done;
  wire [        L-1:0] cmp_ready;
  wire [        L-1:0] app_valid;
  wire [L*QUEUE_W-1:0] app_queue;
  wire [        L-1:0] app_lane;
  wire [ L*CELL_W-1:0] app_first_cell;
  wire [  L*LEN_W-1:0] app_length;
  wire [ L*COPY_W-1:0] app_copies;
  wire [        L-1:0] app_charge;
  wire [L*GROUP_W-1:0] app_group;
  wire [  L*SEQ_W-1:0] app_seq;
  wire [ L*COPY_W-1:0] deq_copies;
  wire [        L-1:0] rel_valid;
  wire [L*QUEUE_W-1:0] rel_queue;
  wire [ L*CELL_W-1:0] rel_cell;
  wire [        L-1:0] rel_last;
  wire [        L-1:0] rel_eop;
  wire [        L-1:0] rel_charge;
  wire [L*GROUP_W-1:0] rel_group;

  ick_multicast #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(NUM_CELLS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .cmp_valid     (cmp_valid),
      .cmp_ready     (cmp_ready),
      .cmp_first_cell(cmp_first_cell),
      .cmp_length    (cmp_length),
      .cmp_dest      (cmp_dest),
      .cmp_class     ({L{1'b0}}),
      .cmp_seq       (cmp_seq),
      .cmp_charge    (cmp_charge),
      .cmp_group     (cmp_group),
      .cmp_copies    (cmp_copies),
      .app_valid     (app_valid),
      .app_ready     (app_ready),
      .app_queue     (app_queue),
      .app_lane      (app_lane),
      .app_first_cell(app_first_cell),
      .app_length    (app_length),
      .app_copies    (app_copies),
      .app_charge    (app_charge),
      .app_group     (app_group),
      .app_seq       (app_seq),
      .deq_valid     ({L{1'b0}}),
      .deq_port      ({L{1'b0}}),
      .deq_class     ({L{1'b0}}),
      .deq_cell      ({(L * CELL_W) {1'b0}}),
      .deq_eop       ({L{1'b0}}),
      .deq_copies    ({(L * COPY_W) {1'b0}}),
      .deq_charge    ({L{1'b0}}),
      .deq_group     ({(L * GROUP_W) {1'b0}}),
      .rel_valid     (rel_valid),
      .rel_queue     (rel_queue),
      .rel_cell      (rel_cell),
      .rel_last      (rel_last),
      .rel_eop       (rel_eop),
      .rel_charge    (rel_charge),
      .rel_group     (rel_group)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // One reset, from the first cycle. Completions come after initialization,
  // name at least one port, and a waiting completion holds its fields, as
  // the grant lanes present them. The queue manager takes an append on port
  // 1 only while it takes one on port 0.
  reg started = 1'b0;
  reg rst_n_d1 = 1'b0;
  reg [L-1:0] waiting;
  reg [L*CMP_W-1:0] held;

  wire [L*CMP_W-1:0] fields = {
    cmp_first_cell[CELL_W+:CELL_W],
    cmp_length[LEN_W+:LEN_W],
    cmp_dest[NUM_PORTS+:NUM_PORTS],
    cmp_seq[NUM_PORTS*SEQ_W+:NUM_PORTS*SEQ_W],
    cmp_charge[1],
    cmp_group[GROUP_W+:GROUP_W],
    cmp_copies[COPY_W+:COPY_W],
    cmp_first_cell[0+:CELL_W],
    cmp_length[0+:LEN_W],
    cmp_dest[0+:NUM_PORTS],
    cmp_seq[0+:NUM_PORTS*SEQ_W],
    cmp_charge[0],
    cmp_group[0+:GROUP_W],
    cmp_copies[0+:COPY_W]
  };

  always @(posedge clk) begin
    started  <= 1'b1;
    rst_n_d1 <= rst_n;
    waiting  <= cmp_valid & ~cmp_ready;
    held     <= fields;
  end

  always @(*) begin
    integer lane;
    if (!started) assume (!rst_n);
    if (rst_n_d1) assume (rst_n);
    if (app_ready[1]) assume (app_ready[0]);
    for (lane = 0; lane < L; lane = lane + 1) begin
      if (cmp_valid[lane]) assume (rst_n && init_done && cmp_dest[lane*NUM_PORTS+:NUM_PORTS] != 0);
      if (rst_n && rst_n_d1 && waiting[lane])
        assume (cmp_valid[lane] && fields[lane*CMP_W+:CMP_W] == held[lane*CMP_W+:CMP_W]);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_both_appends :
  cover property (@(posedge clk) rst_n && (&(app_valid & app_ready)) && app_lane[0] == app_lane[1]);

  wire [3:0] waiting_0 = dut.u_fanout_checker.count[0];

  c_fanout :
  cover property (@(posedge clk)
      rst_n && cmp_valid[0] && cmp_ready[0] && (&cmp_dest[1:0]) && waiting_0 == 3);

endmodule
