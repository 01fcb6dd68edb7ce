// =============================================================================
// ick_fab.v : Ickworth cell-fabric interface top level
// =============================================================================
`include "ick_fab_defs.vh"

module ick_fab #(
`include "ick_fab_params.vh"
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                pclk,
    input  wire                                presetn,

    // Transmit lanes
    input  wire [`ICK_FAB_LANES-1:0]           s_tx_valid,
    output wire [`ICK_FAB_LANES-1:0]           s_tx_ready,
    input  wire [`ICK_FAB_LANES*NODE_W-1:0]    s_tx_dest,
    input  wire [`ICK_FAB_LANES-1:0]           s_tx_eop,
    input  wire [`ICK_FAB_LANES*DATA_W-1:0]    s_tx_data,

    // Credits and flow state to the upstream scheduler
    output wire [NUM_NODES-1:0]                m_credit,
    output wire [NUM_NODES-1:0]                m_dest_up,

    // Backlog reports from the upstream scheduler
    input  wire                                s_backlog_valid,
    input  wire [NODE_W-1:0]                   s_backlog_dest,
    input  wire [BACKLOG_W-1:0]                s_backlog_cells,

    // Fabric links, transmit side
    output wire [NUM_LINKS-1:0]                m_link_valid,
    input  wire [NUM_LINKS-1:0]                m_link_ready,
    output wire [NUM_LINKS*LINK_W-1:0]         m_link_word,
    input  wire [NUM_LINKS-1:0]                link_up,

    // Fabric links, receive side
    input  wire [NUM_LINKS-1:0]                s_link_valid,
    output wire [NUM_LINKS-1:0]                s_link_ready,
    input  wire [NUM_LINKS*LINK_W-1:0]         s_link_word,
    input  wire [NUM_LINKS-1:0]                s_link_error,

    // Receive lanes
    output wire [`ICK_FAB_LANES-1:0]           m_rx_valid,
    input  wire [`ICK_FAB_LANES-1:0]           m_rx_ready,
    output wire [`ICK_FAB_LANES*NODE_W-1:0]    m_rx_src,
    output wire [`ICK_FAB_LANES-1:0]           m_rx_eop,
    output wire [`ICK_FAB_LANES*DATA_W-1:0]    m_rx_data,

    // APB4 register port
    input  wire                                s_apb_psel,
    input  wire                                s_apb_penable,
    input  wire                                s_apb_pwrite,
    input  wire [`ICK_FAB_APB_ADDR_W-1:0]      s_apb_paddr,
    input  wire [31:0]                         s_apb_pwdata,
    input  wire [3:0]                          s_apb_pstrb,
    input  wire [2:0]                          s_apb_pprot,
    output wire [31:0]                         s_apb_prdata,
    output wire                                s_apb_pready,
    output wire                                s_apb_pslverr
);

  localparam L = `ICK_FAB_LANES;
  localparam TX_STATE_W = `ICK_FAB_TX_STATE_W;
  localparam TX_EVENT_W = `ICK_FAB_TX_EVENT_W;
  localparam DROP_W = `ICK_FAB_DROP_W;
  localparam TX_ROOM_W = `ICK_FAB_TX_ROOM_W;

  // ---------------------------------------------------------------------------
  // Size rules
  // ---------------------------------------------------------------------------
  // A size outside the rules instantiates a module that does not exist, so
  // elaboration stops with an error that names the broken rule.
  generate
    if ((NUM_NODES < 2) || (NUM_NODES > 32) || ((NUM_NODES & (NUM_NODES - 1)) != 0))
    begin : g_rule_nodes
      ick_fab_size_rule_num_nodes_must_be_a_power_of_two_from_2_to_32 u_rule ();
    end
    if ((NUM_LINKS < 2) || (NUM_LINKS > 8)) begin : g_rule_links
      ick_fab_size_rule_num_links_must_be_from_2_to_8 u_rule ();
    end
    if ((WINDOW < 4) || (WINDOW > 4096) || ((WINDOW & (WINDOW - 1)) != 0)) begin : g_rule_window
      ick_fab_size_rule_window_must_be_a_power_of_two_from_4_to_4096 u_rule ();
    end
    if ((DATA_W < 1) || (DATA_W > 64)) begin : g_rule_data
      ick_fab_size_rule_data_w_must_be_from_1_to_64 u_rule ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Core reset distribution
  // ---------------------------------------------------------------------------
  // One registered copy of rst_n per unit, kept apart in synthesis so that
  // layout can place each beside its unit.
  (* keep *) reg tx_flow_rst_n_reg;
  (* keep *) reg link_tx_rst_n_reg;
  (* keep *) reg link_rx_rst_n_reg;
  (* keep *) reg reorder_rst_n_reg;
  (* keep *) reg credit_sched_rst_n_reg;
  (* keep *) reg registers_rst_n_reg;

  always @(posedge clk) begin
    tx_flow_rst_n_reg      <= rst_n;
    link_tx_rst_n_reg      <= rst_n;
    link_rx_rst_n_reg      <= rst_n;
    reorder_rst_n_reg      <= rst_n;
    credit_sched_rst_n_reg <= rst_n;
    registers_rst_n_reg    <= rst_n;
  end

  // The units enter reset a cycle after rst_n falls, so the copies mask the
  // control outputs from the first edge.
  wire [        L-1:0] tx_ready;
  wire [NUM_NODES-1:0] credit_pulse;
  wire [NUM_NODES-1:0] dest_up;
  wire [NUM_LINKS-1:0] link_tx_valid;
  wire [NUM_LINKS-1:0] link_rx_ready;
  wire [        L-1:0] rx_valid;

  assign s_tx_ready   = tx_ready & {L{tx_flow_rst_n_reg}};
  assign m_credit     = credit_pulse & {NUM_NODES{tx_flow_rst_n_reg}};
  assign m_dest_up    = dest_up & {NUM_NODES{tx_flow_rst_n_reg}};
  assign m_link_valid = link_tx_valid & {NUM_LINKS{link_tx_rst_n_reg}};
  assign s_link_ready = link_rx_ready & {NUM_LINKS{link_rx_rst_n_reg}};
  assign m_rx_valid   = rx_valid & {L{reorder_rst_n_reg}};

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  wire [          NODE_W-1:0] cfg_node_id;
  wire                        cfg_node_enable;
  wire [       NUM_NODES-1:0] cfg_peer_enable;
  wire [       NUM_LINKS-1:0] cfg_link_enable;
  wire [       QUANTUM_W-1:0] cfg_quantum;
  wire [NUM_NODES*WEIGHT_W-1:0] cfg_weight;
  wire [          RATE_W-1:0] cfg_rate;
  wire [         DEPTH_W-1:0] cfg_bucket_depth;
  wire [          TIME_W-1:0] cfg_loss_timeout;
  wire [          TIME_W-1:0] cfg_quiet_time;
  wire [          TIME_W-1:0] cfg_refresh_period;
  wire [         COUNT_W-1:0] cfg_status_step;

  // ---------------------------------------------------------------------------
  // Node quiet time
  // ---------------------------------------------------------------------------
  // The node is active once it has been enabled for the quiet time. The
  // count is reloaded while the node is disabled, so a reset (which disables
  // the node) and every enable are followed by a full quiet time.
  reg  [TIME_W-1:0] quiet_count_reg;
  reg               node_active_reg;

  always @(posedge clk) begin
    if (!rst_n || !cfg_node_enable) begin
      quiet_count_reg <= cfg_quiet_time;
      node_active_reg <= 1'b0;
    end else begin
      if (quiet_count_reg != {TIME_W{1'b0}}) quiet_count_reg <= quiet_count_reg - 1'b1;
      node_active_reg <= (quiet_count_reg == {TIME_W{1'b0}});
    end
  end

  // ---------------------------------------------------------------------------
  // Transmit flows to link transmit
  // ---------------------------------------------------------------------------
  wire [            L-1:0] cell_valid;
  wire [     L*NODE_W-1:0] cell_dest;
  wire [    L*COUNT_W-1:0] cell_seq;
  wire [            L-1:0] cell_eop;
  wire [     L*DATA_W-1:0] cell_data;
  wire [    TX_ROOM_W-1:0] cell_room;

  wire                     status_msg_valid;
  wire                     status_msg_ready;
  wire [       NODE_W-1:0] status_msg_dest;
  wire [      COUNT_W-1:0] status_msg_number;
  wire [      COUNT_W-1:0] status_msg_sent;
  wire [    BACKLOG_W-1:0] status_msg_backlog;
  wire                     status_msg_init;

  // ---------------------------------------------------------------------------
  // Credit scheduler to link transmit
  // ---------------------------------------------------------------------------
  wire                     credit_msg_valid;
  wire                     credit_msg_ready;
  wire [       NODE_W-1:0] credit_msg_dest;
  wire [      COUNT_W-1:0] credit_msg_limit;
  wire [      COUNT_W-1:0] credit_msg_base;
  wire                     credit_msg_ack;
  wire                     credit_msg_resync;

  // ---------------------------------------------------------------------------
  // Link receive to reorder, transmit flows and credit scheduler
  // ---------------------------------------------------------------------------
  wire [            L-1:0] arrival_valid;
  wire                     arrival_ready;
  wire [     L*NODE_W-1:0] arrival_src;
  wire [    L*COUNT_W-1:0] arrival_seq;
  wire [            L-1:0] arrival_eop;
  wire [     L*DATA_W-1:0] arrival_data;

  wire [            L-1:0] credit_in_valid;
  wire [     L*NODE_W-1:0] credit_in_src;
  wire [    L*COUNT_W-1:0] credit_in_limit;
  wire [    L*COUNT_W-1:0] credit_in_base;
  wire [            L-1:0] credit_in_ack;
  wire [            L-1:0] credit_in_resync;

  wire                     status_in_valid;
  wire [       NODE_W-1:0] status_in_src;
  wire [      COUNT_W-1:0] status_in_number;
  wire [      COUNT_W-1:0] status_in_sent;
  wire [    BACKLOG_W-1:0] status_in_backlog;
  wire                     status_in_init;

  // ---------------------------------------------------------------------------
  // Reorder and credit scheduler
  // ---------------------------------------------------------------------------
  wire [    NUM_NODES-1:0] rx_flow_up;
  wire                     flush_valid;
  wire [       NODE_W-1:0] flush_src;
  wire                     sent_valid;
  wire [       NODE_W-1:0] sent_src;
  wire [      COUNT_W-1:0] sent_count;

  wire [            L-1:0] free_valid;
  wire [     L*NODE_W-1:0] free_src;
  wire [            L-1:0] release_valid;
  wire [     L*NODE_W-1:0] release_src;
  wire                     skip_valid;
  wire [       NODE_W-1:0] skip_src;
  wire [            L-1:0] drop_valid;
  wire [     L*NODE_W-1:0] drop_src;
  wire [     L*DROP_W-1:0] drop_cause;
  wire                     flushed_valid;
  wire [       NODE_W-1:0] flushed_src;
  wire [        OCC_W-1:0] flushed_cells;
  wire [      COUNT_W-1:0] flushed_expected;

  // ---------------------------------------------------------------------------
  // Counter events and status
  // ---------------------------------------------------------------------------
  wire [            L-1:0] tx_event_valid;
  wire [     L*NODE_W-1:0] tx_event_dest;
  wire [ L*TX_EVENT_W-1:0] tx_event_kind;
  wire                     status_down_valid;
  wire [       NODE_W-1:0] status_down_src;
  wire [    NUM_LINKS-1:0] link_sent;
  wire [    NUM_LINKS-1:0] link_discarded;
  wire [    NUM_LINKS-1:0] link_received;
  wire [    NUM_LINKS-1:0] link_check_error;
  wire [    NUM_LINKS-1:0] link_header_error;
  wire [NUM_NODES*TX_STATE_W-1:0] tx_flow_state;

  // ---------------------------------------------------------------------------
  // Transmit flows
  // ---------------------------------------------------------------------------
  ick_fab_tx_flow #(
      .NUM_NODES(NUM_NODES),
      .NUM_LINKS(NUM_LINKS),
      .WINDOW   (WINDOW),
      .DATA_W   (DATA_W)
  ) u_tx_flow (
      .clk               (clk),
      .rst_n             (tx_flow_rst_n_reg),
      .cfg_node_id       (cfg_node_id),
      .node_active       (node_active_reg),
      .cfg_peer_enable   (cfg_peer_enable),
      .cfg_quiet_time    (cfg_quiet_time),
      .cfg_refresh_period(cfg_refresh_period),
      .cfg_status_step   (cfg_status_step),
      .s_tx_valid        (s_tx_valid),
      .s_tx_ready        (tx_ready),
      .s_tx_dest         (s_tx_dest),
      .s_tx_eop          (s_tx_eop),
      .s_tx_data         (s_tx_data),
      .m_credit          (credit_pulse),
      .m_dest_up         (dest_up),
      .s_backlog_valid   (s_backlog_valid),
      .s_backlog_dest    (s_backlog_dest),
      .s_backlog_cells   (s_backlog_cells),
      .credit_in_valid   (credit_in_valid),
      .credit_in_src     (credit_in_src),
      .credit_in_limit   (credit_in_limit),
      .credit_in_base    (credit_in_base),
      .credit_in_ack     (credit_in_ack),
      .credit_in_resync  (credit_in_resync),
      .cell_valid        (cell_valid),
      .cell_dest         (cell_dest),
      .cell_seq          (cell_seq),
      .cell_eop          (cell_eop),
      .cell_data         (cell_data),
      .cell_room         (cell_room),
      .status_msg_valid  (status_msg_valid),
      .status_msg_ready  (status_msg_ready),
      .status_msg_dest   (status_msg_dest),
      .status_msg_number (status_msg_number),
      .status_msg_sent   (status_msg_sent),
      .status_msg_backlog(status_msg_backlog),
      .status_msg_init   (status_msg_init),
      .tx_event_valid    (tx_event_valid),
      .tx_event_dest     (tx_event_dest),
      .tx_event_kind     (tx_event_kind),
      .tx_flow_state     (tx_flow_state)
  );

  // ---------------------------------------------------------------------------
  // Link transmit
  // ---------------------------------------------------------------------------
  ick_fab_link_tx #(
      .NUM_NODES(NUM_NODES),
      .NUM_LINKS(NUM_LINKS),
      .WINDOW   (WINDOW),
      .DATA_W   (DATA_W)
  ) u_link_tx (
      .clk               (clk),
      .rst_n             (link_tx_rst_n_reg),
      .cfg_node_id       (cfg_node_id),
      .node_active       (node_active_reg),
      .cfg_link_enable   (cfg_link_enable),
      .link_up           (link_up),
      .cell_valid        (cell_valid),
      .cell_dest         (cell_dest),
      .cell_seq          (cell_seq),
      .cell_eop          (cell_eop),
      .cell_data         (cell_data),
      .cell_room         (cell_room),
      .credit_msg_valid  (credit_msg_valid),
      .credit_msg_ready  (credit_msg_ready),
      .credit_msg_dest   (credit_msg_dest),
      .credit_msg_limit  (credit_msg_limit),
      .credit_msg_base   (credit_msg_base),
      .credit_msg_ack    (credit_msg_ack),
      .credit_msg_resync (credit_msg_resync),
      .status_msg_valid  (status_msg_valid),
      .status_msg_ready  (status_msg_ready),
      .status_msg_dest   (status_msg_dest),
      .status_msg_number (status_msg_number),
      .status_msg_sent   (status_msg_sent),
      .status_msg_backlog(status_msg_backlog),
      .status_msg_init   (status_msg_init),
      .m_link_valid      (link_tx_valid),
      .m_link_ready      (m_link_ready),
      .m_link_word       (m_link_word),
      .link_sent         (link_sent),
      .link_discarded    (link_discarded)
  );

  // ---------------------------------------------------------------------------
  // Link receive
  // ---------------------------------------------------------------------------
  ick_fab_link_rx #(
      .NUM_NODES(NUM_NODES),
      .NUM_LINKS(NUM_LINKS),
      .WINDOW   (WINDOW),
      .DATA_W   (DATA_W)
  ) u_link_rx (
      .clk              (clk),
      .rst_n            (link_rx_rst_n_reg),
      .cfg_node_id      (cfg_node_id),
      .node_active      (node_active_reg),
      .s_link_valid     (s_link_valid),
      .s_link_ready     (link_rx_ready),
      .s_link_word      (s_link_word),
      .s_link_error     (s_link_error),
      .arrival_valid    (arrival_valid),
      .arrival_ready    (arrival_ready),
      .arrival_src      (arrival_src),
      .arrival_seq      (arrival_seq),
      .arrival_eop      (arrival_eop),
      .arrival_data     (arrival_data),
      .credit_in_valid  (credit_in_valid),
      .credit_in_src    (credit_in_src),
      .credit_in_limit  (credit_in_limit),
      .credit_in_base   (credit_in_base),
      .credit_in_ack    (credit_in_ack),
      .credit_in_resync (credit_in_resync),
      .status_in_valid  (status_in_valid),
      .status_in_src    (status_in_src),
      .status_in_number (status_in_number),
      .status_in_sent   (status_in_sent),
      .status_in_backlog(status_in_backlog),
      .status_in_init   (status_in_init),
      .link_received    (link_received),
      .link_check_error (link_check_error),
      .link_header_error(link_header_error)
  );

  // ---------------------------------------------------------------------------
  // Reorder
  // ---------------------------------------------------------------------------
  ick_fab_reorder #(
      .NUM_NODES(NUM_NODES),
      .NUM_LINKS(NUM_LINKS),
      .WINDOW   (WINDOW),
      .DATA_W   (DATA_W)
  ) u_reorder (
      .clk             (clk),
      .rst_n           (reorder_rst_n_reg),
      .cfg_loss_timeout(cfg_loss_timeout),
      .arrival_valid   (arrival_valid),
      .arrival_ready   (arrival_ready),
      .arrival_src     (arrival_src),
      .arrival_seq     (arrival_seq),
      .arrival_eop     (arrival_eop),
      .arrival_data    (arrival_data),
      .rx_flow_up      (rx_flow_up),
      .flush_valid     (flush_valid),
      .flush_src       (flush_src),
      .sent_valid      (sent_valid),
      .sent_src        (sent_src),
      .sent_count      (sent_count),
      .m_rx_valid      (rx_valid),
      .m_rx_ready      (m_rx_ready),
      .m_rx_src        (m_rx_src),
      .m_rx_eop        (m_rx_eop),
      .m_rx_data       (m_rx_data),
      .free_valid      (free_valid),
      .free_src        (free_src),
      .release_valid   (release_valid),
      .release_src     (release_src),
      .skip_valid      (skip_valid),
      .skip_src        (skip_src),
      .drop_valid      (drop_valid),
      .drop_src        (drop_src),
      .drop_cause      (drop_cause),
      .flushed_valid   (flushed_valid),
      .flushed_src     (flushed_src),
      .flushed_cells   (flushed_cells),
      .flushed_expected(flushed_expected)
  );

  // ---------------------------------------------------------------------------
  // Credit scheduler
  // ---------------------------------------------------------------------------
  ick_fab_credit_sched #(
      .NUM_NODES(NUM_NODES),
      .NUM_LINKS(NUM_LINKS),
      .WINDOW   (WINDOW),
      .DATA_W   (DATA_W)
  ) u_credit_sched (
      .clk               (clk),
      .rst_n             (credit_sched_rst_n_reg),
      .node_active       (node_active_reg),
      .cfg_peer_enable   (cfg_peer_enable),
      .cfg_quantum       (cfg_quantum),
      .cfg_weight        (cfg_weight),
      .cfg_rate          (cfg_rate),
      .cfg_bucket_depth  (cfg_bucket_depth),
      .cfg_refresh_period(cfg_refresh_period),
      .status_in_valid   (status_in_valid),
      .status_in_src     (status_in_src),
      .status_in_number  (status_in_number),
      .status_in_sent    (status_in_sent),
      .status_in_backlog (status_in_backlog),
      .status_in_init    (status_in_init),
      .free_valid        (free_valid),
      .free_src          (free_src),
      .skip_valid        (skip_valid),
      .skip_src          (skip_src),
      .drop_valid        (drop_valid),
      .drop_src          (drop_src),
      .drop_cause        (drop_cause),
      .flushed_valid     (flushed_valid),
      .flushed_src       (flushed_src),
      .flushed_expected  (flushed_expected),
      .rx_flow_up        (rx_flow_up),
      .flush_valid       (flush_valid),
      .flush_src         (flush_src),
      .sent_valid        (sent_valid),
      .sent_src          (sent_src),
      .sent_count        (sent_count),
      .credit_msg_valid  (credit_msg_valid),
      .credit_msg_ready  (credit_msg_ready),
      .credit_msg_dest   (credit_msg_dest),
      .credit_msg_limit  (credit_msg_limit),
      .credit_msg_base   (credit_msg_base),
      .credit_msg_ack    (credit_msg_ack),
      .credit_msg_resync (credit_msg_resync),
      .status_down_valid (status_down_valid),
      .status_down_src   (status_down_src)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  ick_fab_registers #(
      .NUM_NODES(NUM_NODES),
      .NUM_LINKS(NUM_LINKS),
      .WINDOW   (WINDOW),
      .DATA_W   (DATA_W)
  ) u_registers (
      .clk               (clk),
      .rst_n             (registers_rst_n_reg),
      .pclk              (pclk),
      .presetn           (presetn),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_pprot       (s_apb_pprot),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pready      (s_apb_pready),
      .s_apb_pslverr     (s_apb_pslverr),
      .cfg_node_id       (cfg_node_id),
      .cfg_node_enable   (cfg_node_enable),
      .cfg_peer_enable   (cfg_peer_enable),
      .cfg_link_enable   (cfg_link_enable),
      .cfg_quantum       (cfg_quantum),
      .cfg_weight        (cfg_weight),
      .cfg_rate          (cfg_rate),
      .cfg_bucket_depth  (cfg_bucket_depth),
      .cfg_loss_timeout  (cfg_loss_timeout),
      .cfg_quiet_time    (cfg_quiet_time),
      .cfg_refresh_period(cfg_refresh_period),
      .cfg_status_step   (cfg_status_step),
      .node_active       (node_active_reg),
      .link_up           (link_up),
      .tx_flow_state     (tx_flow_state),
      .rx_flow_up        (rx_flow_up),
      .tx_event_valid    (tx_event_valid),
      .tx_event_dest     (tx_event_dest),
      .tx_event_kind     (tx_event_kind),
      .release_valid     (release_valid),
      .release_src       (release_src),
      .skip_valid        (skip_valid),
      .skip_src          (skip_src),
      .drop_valid        (drop_valid),
      .drop_src          (drop_src),
      .drop_cause        (drop_cause),
      .flushed_valid     (flushed_valid),
      .flushed_src       (flushed_src),
      .flushed_cells     (flushed_cells),
      .status_down_valid (status_down_valid),
      .status_down_src   (status_down_src),
      .link_sent         (link_sent),
      .link_discarded    (link_discarded),
      .link_received     (link_received),
      .link_check_error  (link_check_error),
      .link_header_error (link_header_error)
  );

endmodule
