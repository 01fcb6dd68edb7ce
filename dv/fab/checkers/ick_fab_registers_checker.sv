// =============================================================================
// ick_fab_registers_checker.sv : assertions bound into the fabric registers
// =============================================================================
module ick_fab_registers_checker #(
    parameter NODE_W    = 5,
    parameter REQUEST_W = 53,
    parameter CONFIG_W  = 200
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 pclk,
    input logic                 presetn,
    input logic                 psel,
    input logic                 penable,
    input logic                 pready,
    input logic                 pslverr,
    input logic [         31:0] prdata,
    input logic                 req,
    input logic [REQUEST_W-1:0] request,
    input logic                 active_sync,
    input logic                 ack_sync,
    input logic                 ack,
    input logic                 active,
    input logic [         31:0] rdata,
    input logic                 error,
    input logic                 access_valid,
    input logic                 response_valid,
    input logic                 config_write,
    input logic [          2:0] error_flags,
    input logic [          2:0] error_clear,
    input logic [   NODE_W-1:0] node_id,
    input logic                 node_enable,
    input logic [          7:0] quantum,
    input logic [          9:0] rate,
    input logic [         15:0] refresh_period,
    input logic [         15:0] status_step,
    input logic [ CONFIG_W-1:0] config_bus
);

  // $past has no history in the first cycle after power-up
  logic core_started;
  initial core_started = 1'b0;
  always @(posedge clk) core_started <= 1'b1;

  // State is unknown, or random in a run from a random start, until each
  // domain has been through its first reset
  logic core_reset_seen;
  logic apb_reset_seen;
  initial core_reset_seen = 1'b0;
  initial apb_reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) core_reset_seen <= 1'b1;
  always @(posedge pclk) if (!presetn) apb_reset_seen <= 1'b1;

  // req is low from the end of the first APB reset until a transfer starts
  logic apb_reset_done;
  initial apb_reset_done = 1'b0;
  always @(posedge pclk) if (presetn && apb_reset_seen) apb_reset_done <= 1'b1;

  // ---------------------------------------------------------------------------
  // APB4 completion
  // ---------------------------------------------------------------------------
  property p_pready_in_access;
    @(posedge pclk) disable iff (!presetn || !apb_reset_seen) pready |-> psel && penable;
  endproperty
  a_pready_in_access :
  assert property (p_pready_in_access);

  property p_pready_one_cycle;
    @(posedge pclk) disable iff (!presetn || !apb_reset_seen) pready |=> !pready;
  endproperty
  a_pready_one_cycle :
  assert property (p_pready_one_cycle);

  property p_outputs_quiet;
    @(posedge pclk) disable iff (!apb_reset_seen || !presetn) !pready |-> !pslverr && prdata == 32'd0;
  endproperty
  a_outputs_quiet :
  assert property (p_outputs_quiet);

  property p_reset_quiet;
    @(posedge pclk) !presetn |=> !pready && !pslverr;
  endproperty
  a_reset_quiet :
  assert property (p_reset_quiet);

  // ---------------------------------------------------------------------------
  // Crossing handshake
  // ---------------------------------------------------------------------------
  property p_request_stable;
    @(posedge pclk) disable iff (!presetn || !apb_reset_seen) req && $past(
        req
    ) |-> $stable(
        request
    );
  endproperty
  a_request_stable :
  assert property (p_request_stable);

  property p_request_rises_idle;
    @(posedge pclk) disable iff (!presetn || !apb_reset_seen) $rose(
        req
    ) |-> $past(
        !active_sync
    );
  endproperty
  a_request_rises_idle :
  assert property (p_request_rises_idle);

  property p_request_falls_after_ack;
    @(posedge pclk) disable iff (!presetn || !apb_reset_seen) $fell(
        req
    ) |-> $past(
        ack_sync, 2
    );
  endproperty
  a_request_falls_after_ack :
  assert property (p_request_falls_after_ack);

  property p_ack_inside_active;
    @(posedge clk) disable iff (!core_reset_seen || !rst_n) ack |-> active;
  endproperty
  a_ack_inside_active :
  assert property (p_ack_inside_active);

  property p_response_stable;
    @(posedge clk) core_started && ack && $past(
        ack
    ) |-> $stable(
        {error, rdata}
    );
  endproperty
  a_response_stable :
  assert property (p_response_stable);

  // The APB side takes the answer while req is high, so the acknowledge is
  // withdrawn only after req has fallen, a core reset included
  property p_ack_held_for_request;
    @(posedge clk) core_started && core_reset_seen && apb_reset_done && $fell(
        ack
    ) |-> !$past(
        req
    );
  endproperty
  a_ack_held_for_request :
  assert property (p_ack_held_for_request);

  property p_error_carries_no_data;
    @(posedge clk) core_started && $rose(
        ack
    ) && error |-> rdata == 32'd0;
  endproperty
  a_error_carries_no_data :
  assert property (p_error_carries_no_data);

  // ---------------------------------------------------------------------------
  // Core access pipeline
  // ---------------------------------------------------------------------------
  property p_one_access_at_a_time;
    @(posedge clk) disable iff (!rst_n || !core_reset_seen) access_valid |=> !access_valid ##1 !access_valid;
  endproperty
  a_one_access_at_a_time :
  assert property (p_one_access_at_a_time);

  property p_response_in_two;
    @(posedge clk) disable iff (!rst_n || !core_reset_seen) access_valid |-> ##2 response_valid;
  endproperty
  a_response_in_two :
  assert property (p_response_in_two);

  property p_access_while_active;
    @(posedge clk) disable iff (!rst_n || !core_reset_seen) access_valid |-> active && !ack;
  endproperty
  a_access_while_active :
  assert property (p_access_while_active);

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  property p_quantum_rule;
    @(posedge clk) disable iff (!rst_n || !core_reset_seen) quantum >= 8'd4;
  endproperty
  a_quantum_rule :
  assert property (p_quantum_rule);

  property p_rate_rule;
    @(posedge clk) disable iff (!rst_n || !core_reset_seen) rate <= 10'd512;
  endproperty
  a_rate_rule :
  assert property (p_rate_rule);

  property p_refresh_rule;
    @(posedge clk) disable iff (!rst_n || !core_reset_seen) refresh_period >= 16'd64;
  endproperty
  a_refresh_rule :
  assert property (p_refresh_rule);

  property p_status_step_rule;
    @(posedge clk) disable iff (!rst_n || !core_reset_seen) status_step != 16'd0;
  endproperty
  a_status_step_rule :
  assert property (p_status_step_rule);

  property p_node_id_locked;
    @(posedge clk) disable iff (!rst_n || !core_reset_seen) core_started && $past(
        rst_n
    ) && !$stable(
        node_id
    ) |-> $past(
        !node_enable
    );
  endproperty
  a_node_id_locked :
  assert property (p_node_id_locked);

  property p_config_only_by_write;
    @(posedge clk) disable iff (!rst_n || !core_reset_seen) core_started && $past(
        rst_n
    ) && !$stable(
        config_bus
    ) |-> $past(
        config_write
    );
  endproperty
  a_config_only_by_write :
  assert property (p_config_only_by_write);

  // ---------------------------------------------------------------------------
  // Sticky errors
  // ---------------------------------------------------------------------------
  genvar flag;
  generate
    for (flag = 0; flag < 3; flag = flag + 1) begin : g_flag
      property p_flag_held;
        @(posedge clk) disable iff (!rst_n || !core_reset_seen) core_started && $past(
            rst_n
        ) && $fell(
            error_flags[flag]
        ) |-> $past(
            error_clear[flag]
        );
      endproperty
      a_flag_held :
      assert property (p_flag_held);
    end
  endgenerate

endmodule

bind ick_fab_registers ick_fab_registers_checker #(
    .NODE_W(NODE_W),
    .REQUEST_W(REQUEST_W),
    .CONFIG_W (NODE_W + 1 + NUM_NODES + NUM_LINKS + QUANTUM_W + NUM_NODES * WEIGHT_W + RATE_W +
               DEPTH_W + 3 * TIME_W + COUNT_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pclk(pclk),
    .presetn(presetn),
    .psel(s_apb_psel),
    .penable(s_apb_penable),
    .pready(s_apb_pready),
    .pslverr(s_apb_pslverr),
    .prdata(s_apb_prdata),
    .req(apb_req),
    .request({apb_write, apb_strb, apb_wdata, apb_addr}),
    .active_sync(u_apb_slave.active_sync),
    .ack_sync(u_apb_slave.ack_sync),
    .ack(ack_reg),
    .active(active_reg),
    .rdata(rdata_reg),
    .error(error_reg),
    .access_valid(access_valid_reg),
    .response_valid(response_valid),
    .config_write(u_config.write_go),
    .error_flags(u_config.error_reg),
    .error_clear(u_config.error_clear),
    .node_id(cfg_node_id),
    .node_enable(cfg_node_enable),
    .quantum(cfg_quantum),
    .rate(cfg_rate),
    .refresh_period(cfg_refresh_period),
    .status_step(cfg_status_step),
    .config_bus({
      cfg_node_id,
      cfg_node_enable,
      cfg_peer_enable,
      cfg_link_enable,
      cfg_quantum,
      cfg_weight,
      cfg_rate,
      cfg_bucket_depth,
      cfg_loss_timeout,
      cfg_quiet_time,
      cfg_refresh_period,
      cfg_status_step
    })
);
