// =============================================================================
// ick_multicast_fanout_checker.sv : completions against their queue appends
// =============================================================================
`include "ick_defs.vh"

module ick_multicast_fanout_checker #(
    `include "ick_params.vh"
) (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire [                `ICK_LANES-1:0] cmp_valid,
    input wire [                `ICK_LANES-1:0] cmp_ready,
    input wire [         `ICK_LANES*CELL_W-1:0] cmp_first_cell,
    input wire [          `ICK_LANES*LEN_W-1:0] cmp_length,
    input wire [      `ICK_LANES*NUM_PORTS-1:0] cmp_dest,
    input wire [        `ICK_LANES*CLASS_W-1:0] cmp_class,
    input wire [`ICK_LANES*NUM_PORTS*SEQ_W-1:0] cmp_seq,
    input wire [                `ICK_LANES-1:0] cmp_charge,
    input wire [        `ICK_LANES*GROUP_W-1:0] cmp_group,
    input wire [         `ICK_LANES*COPY_W-1:0] cmp_copies,
    input wire [                `ICK_LANES-1:0] app_valid,
    input wire [                `ICK_LANES-1:0] app_ready,
    input wire [        `ICK_LANES*QUEUE_W-1:0] app_queue,
    input wire [                `ICK_LANES-1:0] app_lane,
    input wire [         `ICK_LANES*CELL_W-1:0] app_first_cell,
    input wire [          `ICK_LANES*LEN_W-1:0] app_length,
    input wire [         `ICK_LANES*COPY_W-1:0] app_copies,
    input wire [                `ICK_LANES-1:0] app_charge,
    input wire [        `ICK_LANES*GROUP_W-1:0] app_group,
    input wire [          `ICK_LANES*SEQ_W-1:0] app_seq
);

  // ---------------------------------------------------------------------------
  // Model sizes
  // ---------------------------------------------------------------------------
  // A lane holds two records and the append buffer four appends, so at most
  // six completions of a lane wait for appends. The model has room for two
  // more, so a seventh shows as a failure and not as a wrap.
  localparam L = `ICK_LANES;
  localparam SLOTS = 8;
  localparam WAITING_W = 4;
  localparam FIELD_W = CELL_W + LEN_W + COPY_W + 1 + GROUP_W;
  localparam ENTRY_W = FIELD_W + CLASS_W + NUM_PORTS * SEQ_W;

  reg                  armed = 1'b0;
  wire                 live = armed && rst_n;

  // Completions of each lane in order, with the ports still to append
  reg  [  ENTRY_W-1:0] entry                 [L*SLOTS];
  reg  [NUM_PORTS-1:0] left                  [L*SLOTS];
  reg  [WAITING_W-1:0] count                 [      L];

  // ---------------------------------------------------------------------------
  // Appends, port 0 before port 1
  // ---------------------------------------------------------------------------
  // Each append is checked against the oldest completion of its lane that
  // still has ports to append, after the append on port 0 of the same cycle.
  reg  [        L-1:0] append_ok;
  reg  [        L-1:0] full;
  reg  [          1:0] ended                 [      L];
  reg  [NUM_PORTS-1:0] head_left             [      L];

  always_comb begin
    integer i;
    integer lane;
    integer port;
    integer queue;
    reg [ENTRY_W-1:0] head;
    reg [FIELD_W-1:0] fields;
    append_ok = {L{1'b1}};
    for (lane = 0; lane < L; lane = lane + 1) begin
      ended[lane]     = 2'd0;
      head_left[lane] = left[lane*SLOTS];
    end
    for (i = 0; i < L; i = i + 1) begin
      if (app_valid[i] && app_ready[i]) begin
        lane = int'(app_lane[i]);
        head = entry[lane*SLOTS+int'(ended[lane])];
        queue = int'(app_queue[i*QUEUE_W+:QUEUE_W]);
        port = queue / NUM_CLASSES;
        fields = {
          app_first_cell[i*CELL_W+:CELL_W],
          app_length[i*LEN_W+:LEN_W],
          app_copies[i*COPY_W+:COPY_W],
          app_charge[i],
          app_group[i*GROUP_W+:GROUP_W]
        };
        append_ok[i] = count[lane] > ended[lane] && port < NUM_PORTS && head_left[lane][port] &&
            queue % NUM_CLASSES == int'(head[NUM_PORTS*SEQ_W+:CLASS_W]) &&
            fields == head[ENTRY_W-1-:FIELD_W] &&
            app_seq[i*SEQ_W+:SEQ_W] == head[port*SEQ_W+:SEQ_W];
        head_left[lane][port] = 1'b0;
        if (head_left[lane] == {NUM_PORTS{1'b0}}) begin
          ended[lane] = ended[lane] + 1'b1;
          head_left[lane] = left[lane*SLOTS+int'(ended[lane])];
        end
      end
    end
    for (lane = 0; lane < L; lane = lane + 1) begin
      full[lane] = cmp_valid[lane] && cmp_ready[lane] &&
                   int'(count[lane]) - int'(ended[lane]) >= SLOTS - 2;
    end
  end

  // ---------------------------------------------------------------------------
  // Model update
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    integer lane;
    integer slot;
    integer kept;
    integer gone;

    if (!rst_n) armed <= 1'b1;

    if (!live) begin
      for (lane = 0; lane < L; lane = lane + 1) count[lane] <= {WAITING_W{1'b0}};
    end else begin
      for (lane = 0; lane < L; lane = lane + 1) begin
        gone = int'(ended[lane]);
        kept = int'(count[lane]) - gone;
        for (slot = 0; slot + 2 < SLOTS; slot = slot + 1) begin
          entry[lane*SLOTS+slot] <= entry[lane*SLOTS+slot+gone];
          left[lane*SLOTS+slot]  <= left[lane*SLOTS+slot+gone];
        end
        left[lane*SLOTS] <= head_left[lane];
        if (cmp_valid[lane] && cmp_ready[lane] && kept < SLOTS) begin
          entry[lane*SLOTS+kept] <= {
            cmp_first_cell[lane*CELL_W+:CELL_W],
            cmp_length[lane*LEN_W+:LEN_W],
            cmp_copies[lane*COPY_W+:COPY_W],
            cmp_charge[lane],
            cmp_group[lane*GROUP_W+:GROUP_W],
            cmp_class[lane*CLASS_W+:CLASS_W],
            cmp_seq[lane*NUM_PORTS*SEQ_W+:NUM_PORTS*SEQ_W]
          };
          left[lane*SLOTS+kept] <= cmp_dest[lane*NUM_PORTS+:NUM_PORTS];
        end
        count[lane] <= WAITING_W'(kept + int'(cmp_valid[lane] && cmp_ready[lane]));
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Each accepted completion is appended once at every port of its bitmap,
  // to the queue of its class, with its fields and that port's sequence
  // number, and the completions of a lane are appended in order.
  a_fanout_append_0 :
  assert property (@(posedge clk) !live || append_ok[0]);

  a_fanout_append_1 :
  assert property (@(posedge clk) !live || append_ok[1]);

  a_fanout_room :
  assert property (@(posedge clk) !live || full == {L{1'b0}});

endmodule

bind ick_multicast ick_multicast_fanout_checker #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_CLASSES  (NUM_CLASSES),
    .NUM_CELLS    (NUM_CELLS),
    .MAX_PKT_CELLS(MAX_PKT_CELLS),
    .DESC_PER_POOL(DESC_PER_POOL)
) u_fanout_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .cmp_valid     (cmp_valid),
    .cmp_ready     (cmp_ready),
    .cmp_first_cell(cmp_first_cell),
    .cmp_length    (cmp_length),
    .cmp_dest      (cmp_dest),
    .cmp_class     (cmp_class),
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
    .app_seq       (app_seq)
);
