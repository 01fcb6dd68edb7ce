// =============================================================================
// ick_multicast.v : multicast replication and cell reference counts
// =============================================================================
`include "ick_defs.vh"

module ick_multicast #(
    `include "ick_params.vh"
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_done,

    // Completed packets from the grant engines
    input  wire [                `ICK_LANES-1:0] cmp_valid,
    output wire [                `ICK_LANES-1:0] cmp_ready,
    input  wire [         `ICK_LANES*CELL_W-1:0] cmp_first_cell,
    input  wire [          `ICK_LANES*LEN_W-1:0] cmp_length,
    input  wire [      `ICK_LANES*NUM_PORTS-1:0] cmp_dest,
    input  wire [        `ICK_LANES*CLASS_W-1:0] cmp_class,
    input  wire [`ICK_LANES*NUM_PORTS*SEQ_W-1:0] cmp_seq,
    input  wire [                `ICK_LANES-1:0] cmp_charge,
    input  wire [        `ICK_LANES*GROUP_W-1:0] cmp_group,
    input  wire [         `ICK_LANES*COPY_W-1:0] cmp_copies,

    // Descriptor appends to the queue manager
    output wire [        `ICK_LANES-1:0] app_valid,
    input  wire [        `ICK_LANES-1:0] app_ready,
    output wire [`ICK_LANES*QUEUE_W-1:0] app_queue,
    output wire [        `ICK_LANES-1:0] app_lane,
    output wire [ `ICK_LANES*CELL_W-1:0] app_first_cell,
    output wire [  `ICK_LANES*LEN_W-1:0] app_length,
    output wire [ `ICK_LANES*COPY_W-1:0] app_copies,
    output wire [        `ICK_LANES-1:0] app_charge,
    output wire [`ICK_LANES*GROUP_W-1:0] app_group,
    output wire [  `ICK_LANES*SEQ_W-1:0] app_seq,

    // Dequeued cells
    input wire [        `ICK_LANES-1:0] deq_valid,
    input wire [ `ICK_LANES*PORT_W-1:0] deq_port,
    input wire [`ICK_LANES*CLASS_W-1:0] deq_class,
    input wire [ `ICK_LANES*CELL_W-1:0] deq_cell,
    input wire [        `ICK_LANES-1:0] deq_eop,
    input wire [ `ICK_LANES*COPY_W-1:0] deq_copies,
    input wire [        `ICK_LANES-1:0] deq_charge,
    input wire [`ICK_LANES*GROUP_W-1:0] deq_group,

    // Release stream
    output wire [        `ICK_LANES-1:0] rel_valid,
    output wire [`ICK_LANES*QUEUE_W-1:0] rel_queue,
    output wire [ `ICK_LANES*CELL_W-1:0] rel_cell,
    output wire [        `ICK_LANES-1:0] rel_last,
    output wire [        `ICK_LANES-1:0] rel_eop,
    output wire [        `ICK_LANES-1:0] rel_charge,
    output wire [`ICK_LANES*GROUP_W-1:0] rel_group
);

  localparam L = `ICK_LANES;

  // ---------------------------------------------------------------------------
  // Append entry layout
  // ---------------------------------------------------------------------------
  localparam A_GROUP = 0;
  localparam A_CHARGE = A_GROUP + GROUP_W;
  localparam A_COPIES = A_CHARGE + 1;
  localparam A_LEN = A_COPIES + COPY_W;
  localparam A_CELL = A_LEN + LEN_W;
  localparam A_SEQ = A_CELL + CELL_W;
  localparam A_QUEUE = A_SEQ + SEQ_W;
  localparam A_LANE = A_QUEUE + QUEUE_W;
  localparam APPEND_W = A_LANE + 1;

  wire [         L-1:0] offer_a;
  wire [         L-1:0] offer_b;
  wire [       L*2-1:0] take;
  wire [L*APPEND_W-1:0] cand_a;
  wire [L*APPEND_W-1:0] cand_b;
  wire [L*APPEND_W-1:0] app_entry;

  // ===========================================================================
  // Record queues, one per grant lane
  // ===========================================================================
  genvar lane;
  generate
    for (lane = 0; lane < L; lane = lane + 1) begin : g_lane
      wire [QUEUE_W-1:0] a_queue;
      wire [  SEQ_W-1:0] a_seq;
      wire [ CELL_W-1:0] a_first_cell;
      wire [  LEN_W-1:0] a_length;
      wire [ COPY_W-1:0] a_copies;
      wire               a_charge;
      wire [GROUP_W-1:0] a_group;
      wire [QUEUE_W-1:0] b_queue;
      wire [  SEQ_W-1:0] b_seq;
      wire [ CELL_W-1:0] b_first_cell;
      wire [  LEN_W-1:0] b_length;
      wire [ COPY_W-1:0] b_copies;
      wire               b_charge;
      wire [GROUP_W-1:0] b_group;
      wire               lane_id = lane;

      ick_multicast_lane #(
          .NUM_PORTS    (NUM_PORTS),
          .NUM_CLASSES  (NUM_CLASSES),
          .NUM_CELLS    (NUM_CELLS),
          .MAX_PKT_CELLS(MAX_PKT_CELLS),
          .DESC_PER_POOL(DESC_PER_POOL)
      ) u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .s_valid     (cmp_valid[lane]),
          .s_ready     (cmp_ready[lane]),
          .s_first_cell(cmp_first_cell[lane*CELL_W+:CELL_W]),
          .s_length    (cmp_length[lane*LEN_W+:LEN_W]),
          .s_dest      (cmp_dest[lane*NUM_PORTS+:NUM_PORTS]),
          .s_class     (cmp_class[lane*CLASS_W+:CLASS_W]),
          .s_seq       (cmp_seq[lane*NUM_PORTS*SEQ_W+:NUM_PORTS*SEQ_W]),
          .s_charge    (cmp_charge[lane]),
          .s_group     (cmp_group[lane*GROUP_W+:GROUP_W]),
          .s_copies    (cmp_copies[lane*COPY_W+:COPY_W]),
          .offer_a     (offer_a[lane]),
          .offer_b     (offer_b[lane]),
          .take        (take[lane*2+:2]),
          .a_queue     (a_queue),
          .a_seq       (a_seq),
          .a_first_cell(a_first_cell),
          .a_length    (a_length),
          .a_copies    (a_copies),
          .a_charge    (a_charge),
          .a_group     (a_group),
          .b_queue     (b_queue),
          .b_seq       (b_seq),
          .b_first_cell(b_first_cell),
          .b_length    (b_length),
          .b_copies    (b_copies),
          .b_charge    (b_charge),
          .b_group     (b_group)
      );

      assign cand_a[lane*APPEND_W+:APPEND_W] = {
        lane_id, a_queue, a_seq, a_first_cell, a_length, a_copies, a_charge, a_group
      };
      assign cand_b[lane*APPEND_W+:APPEND_W] = {
        lane_id, b_queue, b_seq, b_first_cell, b_length, b_copies, b_charge, b_group
      };
    end
  endgenerate

  // ===========================================================================
  // Lane arbiter and append buffer
  // ===========================================================================
  ick_multicast_append #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) u_append (
      .clk    (clk),
      .rst_n  (rst_n),
      .offer_a(offer_a),
      .offer_b(offer_b),
      .cand_a (cand_a),
      .cand_b (cand_b),
      .take   (take),
      .m_valid(app_valid),
      .m_ready(app_ready),
      .m_entry(app_entry)
  );

  generate
    for (lane = 0; lane < L; lane = lane + 1) begin : g_port
      wire [APPEND_W-1:0] entry = app_entry[lane*APPEND_W+:APPEND_W];

      assign app_lane[lane]                      = entry[A_LANE];
      assign app_queue[lane*QUEUE_W+:QUEUE_W]    = entry[A_QUEUE+:QUEUE_W];
      assign app_seq[lane*SEQ_W+:SEQ_W]          = entry[A_SEQ+:SEQ_W];
      assign app_first_cell[lane*CELL_W+:CELL_W] = entry[A_CELL+:CELL_W];
      assign app_length[lane*LEN_W+:LEN_W]       = entry[A_LEN+:LEN_W];
      assign app_copies[lane*COPY_W+:COPY_W]     = entry[A_COPIES+:COPY_W];
      assign app_charge[lane]                    = entry[A_CHARGE];
      assign app_group[lane*GROUP_W+:GROUP_W]    = entry[A_GROUP+:GROUP_W];
    end
  endgenerate

  // ===========================================================================
  // Reference counts and release stream
  // ===========================================================================
  ick_multicast_refcount #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) u_refcount (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .deq_valid (deq_valid),
      .deq_port  (deq_port),
      .deq_class (deq_class),
      .deq_cell  (deq_cell),
      .deq_eop   (deq_eop),
      .deq_copies(deq_copies),
      .deq_charge(deq_charge),
      .deq_group (deq_group),
      .rel_valid (rel_valid),
      .rel_queue (rel_queue),
      .rel_cell  (rel_cell),
      .rel_last  (rel_last),
      .rel_eop   (rel_eop),
      .rel_charge(rel_charge),
      .rel_group (rel_group)
  );

endmodule
