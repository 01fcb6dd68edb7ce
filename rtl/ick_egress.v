// =============================================================================
// ick_egress.v : egress scheduler, port engines and dequeue arbiter
// =============================================================================
`include "ick_defs.vh"

module ick_egress #(
    `include "ick_params.vh"
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire [           NUM_PORTS-1:0] s_credit,
    input wire [  NUM_QUEUES*LEVEL_W-1:0] cfg_level,
    input wire [NUM_QUEUES*QUANTUM_W-1:0] cfg_quantum,
    input wire [  NUM_PORTS*CREDIT_W-1:0] cfg_credit_limit,

    // Queue heads
    input  wire [        NUM_QUEUES-1:0] q_ready,
    output wire [        `ICK_LANES-1:0] rm_valid,
    output wire [`ICK_LANES*QUEUE_W-1:0] rm_queue,
    input  wire [ `ICK_LANES*CELL_W-1:0] rm_first_cell,
    input  wire [  `ICK_LANES*LEN_W-1:0] rm_length,
    input  wire [ `ICK_LANES*COPY_W-1:0] rm_copies,
    input  wire [        `ICK_LANES-1:0] rm_charge,
    input  wire [`ICK_LANES*GROUP_W-1:0] rm_group,

    // Cell link memory
    output wire [       NUM_BANKS-1:0] lnk_rd_en,
    output wire [NUM_BANKS*CELL_W-1:0] lnk_rd_addr,
    input  wire [NUM_BANKS*CELL_W-1:0] lnk_rd_data,

    // Dequeue lanes
    output wire [        `ICK_LANES-1:0] m_deq_valid,
    output wire [ `ICK_LANES*PORT_W-1:0] m_deq_port,
    output wire [`ICK_LANES*CLASS_W-1:0] m_deq_class,
    output wire [ `ICK_LANES*CELL_W-1:0] m_deq_cell,
    output wire [        `ICK_LANES-1:0] m_deq_sop,
    output wire [        `ICK_LANES-1:0] m_deq_eop,
    output wire [ `ICK_LANES*COPY_W-1:0] deq_copies,
    output wire [        `ICK_LANES-1:0] deq_charge,
    output wire [`ICK_LANES*GROUP_W-1:0] deq_group,

    output wire [NUM_PORTS-1:0] err_credit_overflow
);

  // ===========================================================================
  // Engine interconnect
  // ===========================================================================
  wire [        NUM_PORTS-1:0] pick_valid;
  wire [NUM_PORTS*CLASS_W-1:0] pick_class;
  wire [        NUM_PORTS-1:0] pick_grant;
  wire [        NUM_PORTS-1:0] desc_valid;
  wire [        NUM_PORTS-1:0] desc_lane;

  wire [        NUM_PORTS-1:0] link_req;
  wire [ NUM_PORTS*BANK_W-1:0] link_bank;
  wire [ NUM_PORTS*CELL_W-1:0] link_cell;
  wire [        NUM_PORTS-1:0] link_grant;

  wire [        NUM_PORTS-1:0] head_valid;
  wire [ NUM_PORTS*CELL_W-1:0] head_cell;
  wire [        NUM_PORTS-1:0] head_sop;
  wire [        NUM_PORTS-1:0] head_eop;
  wire [NUM_PORTS*CLASS_W-1:0] head_class;
  wire [ NUM_PORTS*COPY_W-1:0] head_copies;
  wire [        NUM_PORTS-1:0] head_charge;
  wire [NUM_PORTS*GROUP_W-1:0] head_group;
  wire [        NUM_PORTS-1:0] head_pop;

  // ===========================================================================
  // Port engines
  // ===========================================================================
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire lane = desc_lane[port];

      ick_egress_port #(
          .NUM_PORTS    (NUM_PORTS),
          .NUM_CLASSES  (NUM_CLASSES),
          .NUM_CELLS    (NUM_CELLS),
          .MAX_PKT_CELLS(MAX_PKT_CELLS),
          .DESC_PER_POOL(DESC_PER_POOL)
      ) u_port (
          .clk             (clk),
          .rst_n           (rst_n),
          .s_credit        (s_credit[port]),
          .cfg_level       (cfg_level[port*NUM_CLASSES*LEVEL_W+:NUM_CLASSES*LEVEL_W]),
          .cfg_quantum     (cfg_quantum[port*NUM_CLASSES*QUANTUM_W+:NUM_CLASSES*QUANTUM_W]),
          .cfg_credit_limit(cfg_credit_limit[port*CREDIT_W+:CREDIT_W]),
          .q_ready         (q_ready[port*NUM_CLASSES+:NUM_CLASSES]),
          .pick_valid      (pick_valid[port]),
          .pick_class      (pick_class[port*CLASS_W+:CLASS_W]),
          .pick_grant      (pick_grant[port]),
          .desc_valid      (desc_valid[port]),
          .desc_first_cell (rm_first_cell[lane*CELL_W+:CELL_W]),
          .desc_length     (rm_length[lane*LEN_W+:LEN_W]),
          .desc_copies     (rm_copies[lane*COPY_W+:COPY_W]),
          .desc_charge     (rm_charge[lane]),
          .desc_group      (rm_group[lane*GROUP_W+:GROUP_W]),
          .link_req        (link_req[port]),
          .link_bank       (link_bank[port*BANK_W+:BANK_W]),
          .link_cell       (link_cell[port*CELL_W+:CELL_W]),
          .link_grant      (link_grant[port]),
          .link_data       (lnk_rd_data),
          .head_valid      (head_valid[port]),
          .head_cell       (head_cell[port*CELL_W+:CELL_W]),
          .head_sop        (head_sop[port]),
          .head_eop        (head_eop[port]),
          .head_class      (head_class[port*CLASS_W+:CLASS_W]),
          .head_copies     (head_copies[port*COPY_W+:COPY_W]),
          .head_charge     (head_charge[port]),
          .head_group      (head_group[port*GROUP_W+:GROUP_W]),
          .head_pop        (head_pop[port]),
          .credit_overflow (err_credit_overflow[port])
      );
    end
  endgenerate

  // ===========================================================================
  // Removal lanes
  // ===========================================================================
  ick_egress_remove_arb #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) u_remove_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .pick_valid(pick_valid),
      .pick_class(pick_class),
      .pick_grant(pick_grant),
      .rm_valid  (rm_valid),
      .rm_queue  (rm_queue),
      .desc_valid(desc_valid),
      .desc_lane (desc_lane)
  );

  // ===========================================================================
  // Link reads
  // ===========================================================================
  ick_egress_link_arb #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) u_link_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .link_req   (link_req),
      .link_bank  (link_bank),
      .link_cell  (link_cell),
      .link_grant (link_grant),
      .lnk_rd_en  (lnk_rd_en),
      .lnk_rd_addr(lnk_rd_addr)
  );

  // ===========================================================================
  // Dequeue lanes
  // ===========================================================================
  ick_egress_deq_arb #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) u_deq_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .head_valid (head_valid),
      .head_cell  (head_cell),
      .head_sop   (head_sop),
      .head_eop   (head_eop),
      .head_class (head_class),
      .head_copies(head_copies),
      .head_charge(head_charge),
      .head_group (head_group),
      .head_pop   (head_pop),
      .m_deq_valid(m_deq_valid),
      .m_deq_port (m_deq_port),
      .m_deq_class(m_deq_class),
      .m_deq_cell (m_deq_cell),
      .m_deq_sop  (m_deq_sop),
      .m_deq_eop  (m_deq_eop),
      .deq_copies (deq_copies),
      .deq_charge (deq_charge),
      .deq_group  (deq_group)
  );

endmodule
