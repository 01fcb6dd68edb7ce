// =============================================================================
// ick_fab_registers.v : fabric registers, APB4 port and clock crossing
// =============================================================================
`include "ick_fab_defs.vh"

module ick_fab_registers #(
    `include "ick_fab_params.vh"
) (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire                                          pclk,
    input  wire                                          presetn,
    input  wire                                          s_apb_psel,
    input  wire                                          s_apb_penable,
    input  wire                                          s_apb_pwrite,
    input  wire [               `ICK_FAB_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [                                  31:0] s_apb_pwdata,
    input  wire [                                   3:0] s_apb_pstrb,
    input  wire [                                   2:0] s_apb_pprot,
    output wire [                                  31:0] s_apb_prdata,
    output wire                                          s_apb_pready,
    output wire                                          s_apb_pslverr,
    output wire [                            NODE_W-1:0] cfg_node_id,
    output wire                                          cfg_node_enable,
    output wire [                         NUM_NODES-1:0] cfg_peer_enable,
    output wire [                         NUM_LINKS-1:0] cfg_link_enable,
    output wire [                         QUANTUM_W-1:0] cfg_quantum,
    output wire [                NUM_NODES*WEIGHT_W-1:0] cfg_weight,
    output wire [                            RATE_W-1:0] cfg_rate,
    output wire [                           DEPTH_W-1:0] cfg_bucket_depth,
    output wire [                            TIME_W-1:0] cfg_loss_timeout,
    output wire [                            TIME_W-1:0] cfg_quiet_time,
    output wire [                            TIME_W-1:0] cfg_refresh_period,
    output wire [                           COUNT_W-1:0] cfg_status_step,
    input  wire                                          node_active,
    input  wire [                         NUM_LINKS-1:0] link_up,
    input  wire [     NUM_NODES*`ICK_FAB_TX_STATE_W-1:0] tx_flow_state,
    input  wire [                         NUM_NODES-1:0] rx_flow_up,
    input  wire [                    `ICK_FAB_LANES-1:0] tx_event_valid,
    input  wire [             `ICK_FAB_LANES*NODE_W-1:0] tx_event_dest,
    input  wire [`ICK_FAB_LANES*`ICK_FAB_TX_EVENT_W-1:0] tx_event_kind,
    input  wire [                    `ICK_FAB_LANES-1:0] release_valid,
    input  wire [             `ICK_FAB_LANES*NODE_W-1:0] release_src,
    input  wire                                          skip_valid,
    input  wire [                            NODE_W-1:0] skip_src,
    input  wire [                    `ICK_FAB_LANES-1:0] drop_valid,
    input  wire [             `ICK_FAB_LANES*NODE_W-1:0] drop_src,
    input  wire [    `ICK_FAB_LANES*`ICK_FAB_DROP_W-1:0] drop_cause,
    input  wire                                          flushed_valid,
    input  wire [                            NODE_W-1:0] flushed_src,
    input  wire [                             OCC_W-1:0] flushed_cells,
    input  wire                                          status_down_valid,
    input  wire [                            NODE_W-1:0] status_down_src,
    input  wire [                         NUM_LINKS-1:0] link_sent,
    input  wire [                         NUM_LINKS-1:0] link_discarded,
    input  wire [                         NUM_LINKS-1:0] link_received,
    input  wire [                         NUM_LINKS-1:0] link_check_error,
    input  wire [                         NUM_LINKS-1:0] link_header_error
);

  // PPROT carries no meaning for this block
  // verilator lint_off UNUSEDSIGNAL
  wire [2:0] unused_pprot = s_apb_pprot;
  // verilator lint_on UNUSEDSIGNAL

  localparam ADDR_W = `ICK_FAB_APB_ADDR_W;
  localparam REQUEST_W = ADDR_W + 32 + 4 + 1;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_SETTLE = 2'd1;
  localparam [STATE_W-1:0] ST_WAIT = 2'd2;
  localparam [STATE_W-1:0] ST_DONE = 2'd3;

  // ---------------------------------------------------------------------------
  // APB domain
  // ---------------------------------------------------------------------------
  wire              apb_req;
  wire [ADDR_W-1:0] apb_addr;
  wire [      31:0] apb_wdata;
  wire [       3:0] apb_strb;
  wire              apb_write;
  reg               ack_reg;
  reg               active_reg;
  reg  [      31:0] rdata_reg;
  reg               error_reg;

  ick_apb_slave u_apb_slave (
      .pclk         (pclk),
      .presetn      (presetn),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .req          (apb_req),
      .req_addr     (apb_addr),
      .req_wdata    (apb_wdata),
      .req_strb     (apb_strb),
      .req_write    (apb_write),
      .core_ack     (ack_reg),
      .core_active  (active_reg),
      .core_rdata   (rdata_reg),
      .core_error   (error_reg)
  );

  // ---------------------------------------------------------------------------
  // Request synchronizers
  // ---------------------------------------------------------------------------
  // Left out of the core reset, so that a request met during a core reset is
  // still seen and answered with an error instead of hanging the APB side.
  wire                 req_sync;
  wire [REQUEST_W-1:0] request_sync;

  ick_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_sync_req (
      .clk  (clk),
      .rst_n(1'b1),
      .d    (apb_req),
      .q    (req_sync)
  );

  ick_sync #(
      .WIDTH (REQUEST_W),
      .STAGES(2)
  ) u_sync_request (
      .clk  (clk),
      .rst_n(1'b1),
      .d    ({apb_write, apb_strb, apb_wdata, apb_addr}),
      .q    (request_sync)
  );

  // ---------------------------------------------------------------------------
  // Core responder
  // ---------------------------------------------------------------------------
  reg  [STATE_W-1:0] state_reg;
  reg                access_valid_reg;
  reg                access_write_reg;
  reg  [ ADDR_W-1:0] access_addr_reg;
  reg  [       31:0] access_wdata_reg;
  reg  [       31:0] access_wmask_reg;
  reg  [        1:0] response_delay_reg;

  wire               config_hit;
  wire               config_refused;
  wire [       31:0] config_data;
  wire               counter_hit;
  wire [       31:0] counter_data;

  wire [        3:0] request_strb = request_sync[ADDR_W+32+:4];
  wire               response_valid = response_delay_reg[1];

  // Every target answers two cycles after the access strobe, so the response
  // is timed here once for all of them.
  always @(posedge clk) begin
    if (!rst_n) begin
      response_delay_reg <= 2'b00;
    end else begin
      response_delay_reg <= {response_delay_reg[0], access_valid_reg};
    end
  end

  // In reset every request is answered with an error, but a response already
  // up is held because the APB side may be sampling it.
  always @(posedge clk) begin
    if (!rst_n) begin
      access_valid_reg <= 1'b0;
      if (!req_sync) begin
        state_reg  <= ST_IDLE;
        ack_reg    <= 1'b0;
        active_reg <= 1'b0;
      end else begin
        state_reg  <= ST_DONE;
        ack_reg    <= 1'b1;
        active_reg <= 1'b1;
        if (!ack_reg) begin
          rdata_reg <= 32'd0;
          error_reg <= 1'b1;
        end
      end
    end else begin
      access_valid_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (req_sync) begin
            state_reg  <= ST_SETTLE;
            active_reg <= 1'b1;
          end
        end
        ST_SETTLE: begin
          state_reg        <= ST_WAIT;
          access_valid_reg <= 1'b1;
        end
        ST_WAIT: begin
          if (response_valid) begin
            state_reg <= ST_DONE;
            ack_reg   <= 1'b1;
            rdata_reg <= config_data | counter_data;
            error_reg <= !(config_hit || counter_hit) || config_refused;
          end
        end
        default: begin
          if (!req_sync) begin
            state_reg  <= ST_IDLE;
            ack_reg    <= 1'b0;
            active_reg <= 1'b0;
          end
        end
      endcase
    end
  end

  // The payload is taken a cycle after req_sync rises, once every bit of the
  // synchronized request has settled.
  always @(posedge clk) begin
    if (state_reg == ST_SETTLE) begin
      access_write_reg <= request_sync[REQUEST_W-1];
      access_addr_reg <= request_sync[0+:ADDR_W];
      access_wdata_reg <= request_sync[ADDR_W+:32];
      access_wmask_reg <= {
        {8{request_strb[3]}}, {8{request_strb[2]}}, {8{request_strb[1]}}, {8{request_strb[0]}}
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Register targets
  // ---------------------------------------------------------------------------
  wire [2:0] error_event;

  ick_fab_registers_config #(
      .NUM_NODES(NUM_NODES),
      .NUM_LINKS(NUM_LINKS),
      .WINDOW   (WINDOW),
      .DATA_W   (DATA_W)
  ) u_config (
      .clk               (clk),
      .rst_n             (rst_n),
      .access_valid      (access_valid_reg),
      .access_write      (access_write_reg),
      .access_addr       (access_addr_reg),
      .access_wdata      (access_wdata_reg),
      .access_wmask      (access_wmask_reg),
      .resp_hit          (config_hit),
      .resp_refused      (config_refused),
      .resp_data         (config_data),
      .error_event       (error_event),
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
      .node_active       (node_active),
      .link_up           (link_up),
      .tx_flow_state     (tx_flow_state),
      .rx_flow_up        (rx_flow_up)
  );

  ick_fab_registers_counters #(
      .NUM_NODES(NUM_NODES),
      .NUM_LINKS(NUM_LINKS),
      .WINDOW   (WINDOW),
      .DATA_W   (DATA_W)
  ) u_counters (
      .clk              (clk),
      .rst_n            (rst_n),
      .access_valid     (access_valid_reg),
      .access_write     (access_write_reg),
      .access_addr      (access_addr_reg),
      .access_wmask     (access_wmask_reg),
      .resp_hit         (counter_hit),
      .resp_data        (counter_data),
      .error_event      (error_event),
      .tx_event_valid   (tx_event_valid),
      .tx_event_dest    (tx_event_dest),
      .tx_event_kind    (tx_event_kind),
      .release_valid    (release_valid),
      .release_src      (release_src),
      .skip_valid       (skip_valid),
      .skip_src         (skip_src),
      .drop_valid       (drop_valid),
      .drop_src         (drop_src),
      .drop_cause       (drop_cause),
      .flushed_valid    (flushed_valid),
      .flushed_src      (flushed_src),
      .flushed_cells    (flushed_cells),
      .status_down_valid(status_down_valid),
      .status_down_src  (status_down_src),
      .link_sent        (link_sent),
      .link_discarded   (link_discarded),
      .link_received    (link_received),
      .link_check_error (link_check_error),
      .link_header_error(link_header_error)
  );

endmodule
