// =============================================================================
// tb_top.sv : ick_tm testbench top level
// =============================================================================
// The gate-level run takes no RTL header, and uses none of its widths
`ifndef ICK_GATES
`include "ick_defs.vh"
`endif

module tb_top;
  import ick_tb_pkg::*;

  parameter int NUM_PORTS     = 16;
  parameter int NUM_CLASSES   = 8;
  parameter int NUM_CELLS     = 4096;
  parameter int DESC_PER_POOL = 2048;

  localparam int NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int NUM_GROUPS = NUM_PORTS * NUM_CLASSES;
  localparam int PORT_W     = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int CLASS_W    = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1;
  localparam int CELL_W     = $clog2(NUM_CELLS);
  localparam int COUNT_W    = CELL_W + 1;
  localparam int DCOUNT_W   = $clog2(2 * DESC_PER_POOL) + 1;
  localparam int LEN_W      = 6;
  localparam int TAG_W      = 16;
  localparam int CFG_W      = NUM_QUEUES * (6 + 2 * COUNT_W) + NUM_CLASSES * (1 + 4 * COUNT_W) +
                              4 * COUNT_W + 3 * DCOUNT_W;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  logic clk  = 1'b0;
  logic pclk = 1'b0;

  always #1.25 clk  = ~clk;
  always #4.85 pclk = ~pclk;

  ick_tm_if vif (.clk(clk), .pclk(pclk));

  // ---------------------------------------------------------------------------
  // Packed lanes
  // ---------------------------------------------------------------------------
  // The interface fields have the widths of 16 ports and 8 classes. Inputs
  // are cut down to the instance and outputs are zero-extended.
  localparam int CAUSES_W = NUM_PORTS * CAUSE_W;

  wire [2*TAG_W-1:0]        enq_tag;
  wire [2*LEN_W-1:0]        enq_length;
  wire [2*NUM_PORTS-1:0]    enq_dest;
  wire [2*CLASS_W-1:0]      enq_class;
  wire [2*PORT_W-1:0]       enq_src_port;
  wire [2*CLASS_W-1:0]      enq_src_prio;
  wire [2*TAG_W-1:0]        dec_tag;
  wire [2*NUM_PORTS-1:0]    dec_admit;
  wire [2*CAUSES_W-1:0]     dec_cause;
  wire [2*TAG_W-1:0]        grant_tag;
  wire [2*CELL_W-1:0]       grant_cell;
  wire [2*PORT_W-1:0]       deq_port;
  wire [2*CLASS_W-1:0]      deq_class;
  wire [2*CELL_W-1:0]       deq_cell;
  wire [NUM_GROUPS-1:0]     pause;

  for (genvar i = 0; i < 2; i++) begin : g_lane
    assign enq_tag[i*TAG_W +: TAG_W]              = vif.enq_tag[i];
    assign enq_length[i*LEN_W +: LEN_W]           = vif.enq_length[i];
    assign enq_dest[i*NUM_PORTS +: NUM_PORTS]     = vif.enq_dest[i][NUM_PORTS-1:0];
    assign enq_class[i*CLASS_W +: CLASS_W]        = vif.enq_class[i][CLASS_W-1:0];
    assign enq_src_port[i*PORT_W +: PORT_W]       = vif.enq_src_port[i][PORT_W-1:0];
    assign enq_src_prio[i*CLASS_W +: CLASS_W]     = vif.enq_src_prio[i][CLASS_W-1:0];
    assign vif.dec_tag[i]                         = dec_tag[i*TAG_W +: TAG_W];
    assign vif.dec_admit[i]                       = 16'(dec_admit[i*NUM_PORTS +: NUM_PORTS]);
    assign vif.dec_cause[i]                       = dec_cause[i*CAUSES_W +: CAUSES_W];
    assign vif.grant_tag[i]                       = grant_tag[i*TAG_W +: TAG_W];
    assign vif.grant_cell[i]                      = 16'(grant_cell[i*CELL_W +: CELL_W]);
    assign vif.deq_port[i]                        = 4'(deq_port[i*PORT_W +: PORT_W]);
    assign vif.deq_class[i]                       = 3'(deq_class[i*CLASS_W +: CLASS_W]);
    assign vif.deq_cell[i]                        = 16'(deq_cell[i*CELL_W +: CELL_W]);
  end

  assign vif.pause = 128'(pause);

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  // The netlist of the gate-level run has its parameters fixed and no
  // hierarchy, so checkers and observation nets are left out there.
`ifdef ICK_GATES
  ick_tm dut (
`else
  ick_tm #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) dut (
`endif
      .clk          (clk),
      .rst_n        (vif.rst_n),
      .pclk         (pclk),
      .presetn      (vif.presetn),
      .s_enq_valid  (vif.enq_valid),
      .s_enq_ready  (vif.enq_ready),
      .s_enq_tag    (enq_tag),
      .s_enq_length (enq_length),
      .s_enq_dest   (enq_dest),
      .s_enq_class  (enq_class),
      .s_enq_src_port(enq_src_port),
      .s_enq_src_prio(enq_src_prio),
      .m_dec_valid  (vif.dec_valid),
      .m_dec_tag    (dec_tag),
      .m_dec_admit  (dec_admit),
      .m_dec_cause  (dec_cause),
      .m_grant_valid(vif.grant_valid),
      .m_grant_ready(vif.grant_ready),
      .m_grant_tag  (grant_tag),
      .m_grant_cell (grant_cell),
      .m_grant_first(vif.grant_first),
      .m_grant_last (vif.grant_last),
      .m_deq_valid  (vif.deq_valid),
      .m_deq_port   (deq_port),
      .m_deq_class  (deq_class),
      .m_deq_cell   (deq_cell),
      .m_deq_sop    (vif.deq_sop),
      .m_deq_eop    (vif.deq_eop),
      .s_credit     (vif.credit[NUM_PORTS-1:0]),
      .m_pause      (pause),
      .s_apb_psel   (vif.psel),
      .s_apb_penable(vif.penable),
      .s_apb_pwrite (vif.pwrite),
      .s_apb_paddr  (vif.paddr),
      .s_apb_pwdata (vif.pwdata),
      .s_apb_pstrb  (vif.pstrb),
      .s_apb_pprot  (vif.pprot),
      .s_apb_prdata (vif.prdata),
      .s_apb_pready (vif.pready),
      .s_apb_pslverr(vif.pslverr)
  );

`ifndef ICK_GATES
  bind ick_tm ick_tm_checker #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) u_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .presetn       (presetn),
      .pclk          (pclk),
      .s_enq_valid   (s_enq_valid),
      .s_enq_ready   (s_enq_ready),
      .s_enq_tag     (s_enq_tag),
      .s_enq_length  (s_enq_length),
      .s_enq_dest    (s_enq_dest),
      .s_enq_class   (s_enq_class),
      .s_enq_src_port(s_enq_src_port),
      .s_enq_src_prio(s_enq_src_prio),
      .m_dec_valid   (m_dec_valid),
      .m_dec_tag     (m_dec_tag),
      .m_dec_admit   (m_dec_admit),
      .m_grant_valid (m_grant_valid),
      .m_grant_ready (m_grant_ready),
      .m_grant_tag   (m_grant_tag),
      .m_grant_cell  (m_grant_cell),
      .m_grant_first (m_grant_first),
      .m_grant_last  (m_grant_last),
      .m_deq_valid   (m_deq_valid),
      .m_deq_port    (m_deq_port),
      .m_deq_class   (m_deq_class),
      .m_deq_cell    (m_deq_cell),
      .m_deq_sop     (m_deq_sop),
      .m_deq_eop     (m_deq_eop),
      .m_pause       (m_pause),
      .s_apb_pready  (s_apb_pready),
      .s_apb_pslverr (s_apb_pslverr),
      .obs_free_cells(obs_free_cells),
      .init_done     (init_done)
  );

  // Credit counters of the port engines
  wire [NUM_PORTS*`ICK_CREDIT_W-1:0] port_credit;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_credit
    assign port_credit[p*`ICK_CREDIT_W +: `ICK_CREDIT_W] = dut.u_egress.g_port[p].u_port.credit_reg;
  end

  // Bound parameters are taken from the ick_tm instance. The specification's
  // dequeue bound holds only in a block of at most two ports with one class
  // each, so it is checked there alone. The model invariants follow the cells
  // that change instead of walking every cell each cycle.
  bind ick_tm ick_core_checker #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL),
      .DEQ_BOUND    ((NUM_PORTS <= 2 && NUM_CLASSES == 1) ? 30 : 0),
      .STREAM_CHECKS(1),
      .CELL_WALK    (0)
  ) u_core_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_enq_valid   (s_enq_valid),
      .s_enq_ready   (s_enq_ready),
      .s_enq_length  (s_enq_length),
      .s_enq_class   (s_enq_class),
      .m_dec_valid   (m_dec_valid),
      .m_dec_admit   (m_dec_admit),
      .m_grant_valid (m_grant_valid),
      .m_grant_ready (m_grant_ready),
      .m_grant_cell  (m_grant_cell),
      .m_grant_first (m_grant_first),
      .m_grant_last  (m_grant_last),
      .m_deq_valid   (m_deq_valid),
      .m_deq_port    (m_deq_port),
      .m_deq_class   (m_deq_class),
      .m_deq_cell    (m_deq_cell),
      .m_deq_sop     (m_deq_sop),
      .m_deq_eop     (m_deq_eop),
      .port_credit   (tb_top.port_credit),
      .cfg_quantum   (cfg_quantum),
      .obs_free_cells(obs_free_cells),
      .init_done     (init_done),
      .deq_copies    (deq_copies),
      .rel_valid     (rel_valid),
      .rel_last      (rel_last),
      .rel_cell      (rel_cell)
  );

  // ---------------------------------------------------------------------------
  // Observation nets
  // ---------------------------------------------------------------------------
  for (genvar q = 0; q < NQ; q++) begin : g_obs
    if (q < NUM_QUEUES) begin : g_queue
      assign vif.obs_queue_count[q] = 17'(dut.obs_queue_count[q*COUNT_W +: COUNT_W]);
    end else begin : g_queue_none
      assign vif.obs_queue_count[q] = '0;
    end
    if (q < NUM_GROUPS) begin : g_group
      assign vif.obs_group_shared[q]   = 17'(dut.obs_group_shared[q*COUNT_W +: COUNT_W]);
      assign vif.obs_group_headroom[q] = 17'(dut.obs_group_headroom[q*COUNT_W +: COUNT_W]);
    end else begin : g_group_none
      assign vif.obs_group_shared[q]   = '0;
      assign vif.obs_group_headroom[q] = '0;
    end
  end

  assign vif.obs_buffer_used   = 17'(dut.obs_buffer_used);
  assign vif.obs_shared_used   = 17'(dut.obs_shared_used);
  assign vif.obs_headroom_used = 17'(dut.obs_headroom_used);
  assign vif.obs_desc_used     = 17'(dut.obs_desc_used);
  assign vif.obs_free_cells    = 17'(dut.obs_free_cells);
  assign vif.init_done         = dut.init_done;

  // Shadowed settings only, to find the edge at which a commit lands
  wire [CFG_W-1:0] cfg_active = {
      dut.cfg_policy, dut.cfg_alpha, dut.cfg_min, dut.cfg_max, dut.cfg_shared_size,
      dut.cfg_desc_reserve, dut.cfg_lossless, dut.cfg_group_limit, dut.cfg_headroom_limit,
      dut.cfg_xoff, dut.cfg_xon, dut.cfg_headroom_size, dut.cfg_shared_xoff_margin,
      dut.cfg_shared_xon_margin, dut.cfg_desc_xoff_margin, dut.cfg_desc_xon_margin};
`else
  for (genvar q = 0; q < NQ; q++) begin : g_obs
    assign vif.obs_queue_count[q]    = '0;
    assign vif.obs_group_shared[q]   = '0;
    assign vif.obs_group_headroom[q] = '0;
  end

  assign vif.obs_buffer_used   = '0;
  assign vif.obs_shared_used   = '0;
  assign vif.obs_headroom_used = '0;
  assign vif.obs_desc_used     = '0;
  assign vif.obs_free_cells    = '0;
  assign vif.init_done         = vif.enq_ready[0];

  wire [CFG_W-1:0] cfg_active = '0;
`endif

  logic [CFG_W-1:0] cfg_last;

  always @(posedge clk) cfg_last <= cfg_active;
  assign vif.cfg_changed = vif.rst_n && (cfg_active != cfg_last);

  // ---------------------------------------------------------------------------
  // Control outputs known after reset
  // ---------------------------------------------------------------------------
  // The model samples two-state copies, so an unknown left by the reset, as in
  // the netlist run from X, is caught here. The check starts when init_done
  // rises, and at the latest at the initialization bound.
  int unsigned released_cycles = 0;

  always @(posedge clk) begin
    released_cycles <= (vif.rst_n === 1'b1) ? released_cycles + 1 : 0;
    if (vif.rst_n === 1'b1 && (vif.init_done === 1'b1 || released_cycles > init_bound_of(NUM_CELLS, DESC_PER_POOL)) &&
        $isunknown({vif.enq_ready, vif.dec_valid, vif.grant_valid, vif.deq_valid, vif.pause}))
      $error("control output unknown after reset: s_enq_ready %b m_dec_valid %b m_grant_valid %b m_deq_valid %b m_pause %h",
             vif.enq_ready, vif.dec_valid, vif.grant_valid, vif.deq_valid, vif.pause);
  end

  always @(posedge pclk)
    if (vif.presetn === 1'b1 && $isunknown({vif.pready, vif.pslverr}))
      $error("APB control output unknown after reset: s_apb_pready %b s_apb_pslverr %b",
             vif.pready, vif.pslverr);

  // ---------------------------------------------------------------------------
  // Test selection and watchdog
  // ---------------------------------------------------------------------------
  ick_env   env;
  ick_tests tests;

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    set_geometry(NUM_PORTS, NUM_CLASSES);
    env   = new(vif, NUM_CELLS, DESC_PER_POOL);
`ifdef ICK_GATES
    env.model.check_counters = 0;
`endif
    tests = new(env);
    tests.run(name);
    $finish;
  end

  // APB cover points
  always @(posedge pclk) if (env != null) env.model.cover_apb(vif.presetn, vif.psel, vif.rst_n);

  initial begin
    longint limit;
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = 400000;
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: test ran %0d cycles", limit);
  end

endmodule
