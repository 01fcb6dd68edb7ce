// =============================================================================
// tb_top.sv : ick_fab testbench top level
// =============================================================================

module tb_top;
  import ick_fab_tb_pkg::*;

  parameter int NUM_DUTS  = 1;
  parameter int NUM_NODES = NN;
  parameter int NUM_LINKS = MAX_LINKS;
  parameter int WINDOW    = 256;

  // A block smaller than the product has narrower node fields, so its link
  // words are converted to the product layout and back
  localparam int NODE_BITS = $clog2(NUM_NODES);
  localparam int WORD_BITS = 2 + 2 * NODE_BITS + BODY_W;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  logic clk  = 1'b0;
  logic pclk = 1'b0;

  always #1.25 clk  = ~clk;
  always #4.85 pclk = ~pclk;

  virtual ick_fab_if vifs_by_index [NUM_DUTS];

  // ---------------------------------------------------------------------------
  // Blocks under test
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < NUM_DUTS; i++) begin : g_node
    ick_fab_if vif (
        .clk (clk),
        .pclk(pclk)
    );

`ifndef ICK_FAB_NO_DUT
    wire [LANES*NODE_BITS-1:0]     tx_dest;
    wire [NUM_NODES-1:0]           credit;
    wire [NUM_NODES-1:0]           dest_up;
    wire [NUM_LINKS-1:0]           out_valid;
    wire [NUM_LINKS*WORD_BITS-1:0] out_word;
    wire [NUM_LINKS-1:0]           in_ready;
    wire [NUM_LINKS*WORD_BITS-1:0] in_word;
    wire [LANES*NODE_BITS-1:0]     rx_src;
    logic [MAX_LINKS-1:0][LINK_W-1:0] out_word_wide;
    logic [LANES-1:0][NODE_W-1:0]  rx_src_wide;

    // node fields
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      assign tx_dest[l*NODE_BITS +: NODE_BITS] = vif.tx_dest[l][NODE_BITS-1:0];
      assign rx_src_wide[l] = NODE_W'(rx_src[l*NODE_BITS +: NODE_BITS]);
    end
    assign vif.rx_src  = rx_src_wide;
    assign vif.credit  = 32'(credit);
    assign vif.dest_up = 32'(dest_up);

    // link words: type, source, destination and body
    for (genvar k = 0; k < MAX_LINKS; k++) begin : g_link
      if (k < NUM_LINKS) begin : g_used
        localparam int B = k * WORD_BITS;
        assign out_word_wide[k] = {out_word[B+2+2*NODE_BITS +: BODY_W],
                                   NODE_W'(out_word[B+2+NODE_BITS +: NODE_BITS]),
                                   NODE_W'(out_word[B+2 +: NODE_BITS]),
                                   out_word[B +: 2]};
        assign in_word[B +: WORD_BITS] = {vif.in_word[k][HEADER_W +: BODY_W],
                                          vif.in_word[k][2+NODE_W +: NODE_BITS],
                                          vif.in_word[k][2 +: NODE_BITS],
                                          vif.in_word[k][1:0]};
      end else begin : g_unused
        assign out_word_wide[k] = '0;
      end
    end
    assign vif.out_word  = out_word_wide;
    assign vif.out_valid = MAX_LINKS'(out_valid);
    assign vif.in_ready  = MAX_LINKS'(in_ready);

    // The netlist of the gate-level run has its sizes fixed.
`ifdef ICK_GATES
    ick_fab dut (
`else
    ick_fab #(
        .NUM_NODES(NUM_NODES),
        .NUM_LINKS(NUM_LINKS),
        .WINDOW   (WINDOW),
        .DATA_W   (32)
    ) dut (
`endif
        .clk            (clk),
        .rst_n          (vif.rst_n),
        .pclk           (pclk),
        .presetn        (vif.presetn),
        .s_tx_valid     (vif.tx_valid),
        .s_tx_ready     (vif.tx_ready),
        .s_tx_dest      (tx_dest),
        .s_tx_eop       (vif.tx_eop),
        .s_tx_data      (vif.tx_data),
        .m_credit       (credit),
        .m_dest_up      (dest_up),
        .s_backlog_valid(vif.backlog_valid),
        .s_backlog_dest (vif.backlog_dest[NODE_BITS-1:0]),
        .s_backlog_cells(vif.backlog_cells),
        .m_link_valid   (out_valid),
        .m_link_ready   (vif.out_ready[NUM_LINKS-1:0]),
        .m_link_word    (out_word),
        .link_up        (vif.link_up[NUM_LINKS-1:0]),
        .s_link_valid   (vif.in_valid[NUM_LINKS-1:0]),
        .s_link_ready   (in_ready),
        .s_link_word    (in_word),
        .s_link_error   (vif.in_error[NUM_LINKS-1:0]),
        .m_rx_valid     (vif.rx_valid),
        .m_rx_ready     (vif.rx_ready),
        .m_rx_src       (rx_src),
        .m_rx_eop       (vif.rx_eop),
        .m_rx_data      (vif.rx_data),
        .s_apb_psel     (vif.psel),
        .s_apb_penable  (vif.penable),
        .s_apb_pwrite   (vif.pwrite),
        .s_apb_paddr    (vif.paddr),
        .s_apb_pwdata   (vif.pwdata),
        .s_apb_pstrb    (vif.pstrb),
        .s_apb_pprot    (vif.pprot),
        .s_apb_prdata   (vif.prdata),
        .s_apb_pready   (vif.pready),
        .s_apb_pslverr  (vif.pslverr)
    );
`else
    // Environment self-test build: the ports stay idle
    assign vif.tx_ready  = '0;
    assign vif.credit    = '0;
    assign vif.dest_up   = '0;
    assign vif.out_valid = '0;
    assign vif.out_word  = '0;
    assign vif.in_ready  = '0;
    assign vif.rx_valid  = '0;
    assign vif.rx_src    = '0;
    assign vif.rx_eop    = '0;
    assign vif.rx_data   = '0;
    assign vif.prdata    = '0;
    assign vif.pready    = 1'b1;
    assign vif.pslverr   = 1'b0;
`endif

    // -------------------------------------------------------------------------
    // Control outputs known after reset
    // -------------------------------------------------------------------------
    // The monitors sample two-state copies, so an unknown left by the reset,
    // as in the netlist run from X, is caught here and fails the test.
    always @(posedge clk)
      if (vif.rst_n === 1'b1 &&
          $isunknown({vif.tx_ready, vif.credit, vif.dest_up, vif.out_valid, vif.in_ready, vif.rx_valid}))
        fail("tb_top", $sformatf("block %0d: control output unknown after reset: s_tx_ready %b m_credit %h m_dest_up %h m_link_valid %b s_link_ready %b m_rx_valid %b",
                                 i, vif.tx_ready, vif.credit, vif.dest_up, vif.out_valid, vif.in_ready, vif.rx_valid));

    always @(posedge pclk)
      if (vif.presetn === 1'b1 && $isunknown({vif.pready, vif.pslverr}))
        fail("tb_top", $sformatf("block %0d: APB control output unknown after reset: s_apb_pready %b s_apb_pslverr %b",
                                 i, vif.pready, vif.pslverr));

    initial vifs_by_index[i] = vif;
  end

  // The bound checkers look into the RTL, so the gate-level run leaves them out.
`ifndef ICK_FAB_NO_DUT
`ifndef ICK_GATES
  bind ick_fab ick_fab_checker #(
      .NUM_NODES(NUM_NODES),
      .NUM_LINKS(NUM_LINKS),
      .WINDOW   (WINDOW),
      .DATA_W   (DATA_W)
  ) u_checker (
      .clk            (clk),
      .rst_n          (rst_n),
      .pclk           (pclk),
      .presetn        (presetn),
      .cfg_node_id    (cfg_node_id),
      .cfg_link_enable(cfg_link_enable),
      .node_active    (node_active_reg),
      .s_tx_valid     (s_tx_valid),
      .s_tx_ready     (s_tx_ready),
      .s_tx_dest      (s_tx_dest),
      .s_tx_eop       (s_tx_eop),
      .s_tx_data      (s_tx_data),
      .m_credit       (m_credit),
      .m_dest_up      (m_dest_up),
      .m_link_valid   (m_link_valid),
      .m_link_ready   (m_link_ready),
      .m_link_word    (m_link_word),
      .link_up        (link_up),
      .s_link_valid   (s_link_valid),
      .s_link_ready   (s_link_ready),
      .s_link_word    (s_link_word),
      .s_link_error   (s_link_error),
      .m_rx_valid     (m_rx_valid),
      .m_rx_ready     (m_rx_ready),
      .m_rx_src       (m_rx_src),
      .m_rx_eop       (m_rx_eop),
      .m_rx_data      (m_rx_data),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pready   (s_apb_pready),
      .s_apb_pslverr  (s_apb_pslverr)
  );
`endif
`endif

  // ---------------------------------------------------------------------------
  // Test selection and watchdog
  // ---------------------------------------------------------------------------
  fab_env   env;
  fab_tests tests;

  initial begin
    string name;
    int node;
    if (!$value$plusargs("TEST=%s", name)) name = "fab_smoke";
    if (!$value$plusargs("NODE=%d", node)) node = 0;
    num_nodes = NUM_NODES;
    num_links = NUM_LINKS;
    #0;
    env = new(WINDOW);
    for (int i = 0; i < NUM_DUTS; i++) void'(env.add_dut(vifs_by_index[i], (node + i) % NUM_NODES));
    tests = new(env);
    tests.run(name);
    $finish;
  end

  initial begin
    longint limit;
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = 200000;
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: test ran %0d cycles", limit);
  end

endmodule
