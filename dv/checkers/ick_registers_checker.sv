// =============================================================================
// ick_registers_checker.sv : assertions bound into ick_registers
// =============================================================================
module ick_registers_checker #(
    parameter NUM_QUEUES = 128,
    parameter ACC_W      = 9,
    parameter NUM_ACCS   = 1024,
    parameter ADDR_W     = 7
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      pclk,
    input logic                      presetn,
    input logic                      psel,
    input logic                      penable,
    input logic                      pready,
    input logic                      pslverr,
    input logic [              31:0] prdata,
    input logic                      req,
    input logic [              52:0] request,
    input logic                      active_sync,
    input logic                      ack_sync,
    input logic                      ack,
    input logic                      active,
    input logic [              31:0] rdata,
    input logic                      error,
    input logic                      access_valid,
    input logic [               2:0] target_valid,
    input logic                      units_init_done,
    input logic                      commit_busy,
    input logic [NUM_ACCS*ACC_W-1:0] acc_flat,
    input logic                      ram_wr_en,
    input logic [        ADDR_W-1:0] ram_wr_addr,
    input logic                      ram_rd_en,
    input logic [        ADDR_W-1:0] ram_rd_addr
);

  // ---------------------------------------------------------------------------
  // APB4 completion
  // ---------------------------------------------------------------------------
  property p_pready_in_access;
    @(posedge pclk) disable iff (!presetn) pready |-> psel && penable;
  endproperty
  a_pready_in_access :
  assert property (p_pready_in_access);

  property p_pready_one_cycle;
    @(posedge pclk) disable iff (!presetn) pready |=> !pready;
  endproperty
  a_pready_one_cycle :
  assert property (p_pready_one_cycle);

  property p_outputs_quiet;
    @(posedge pclk) !pready |-> !pslverr && prdata == 32'd0;
  endproperty
  a_outputs_quiet :
  assert property (p_outputs_quiet);

  property p_reset_quiet;
    @(posedge pclk) !presetn |=> !pready && !pslverr;
  endproperty
  a_reset_quiet :
  assert property (p_reset_quiet);

  // ---------------------------------------------------------------------------
  // Request side of the crossing
  // ---------------------------------------------------------------------------
  property p_request_stable;
    @(posedge pclk) disable iff (!presetn) req && $past(
        req
    ) |-> $stable(
        request
    );
  endproperty
  a_request_stable :
  assert property (p_request_stable);

  property p_request_rises_idle;
    @(posedge pclk) disable iff (!presetn) $rose(
        req
    ) |-> $past(
        !active_sync
    );
  endproperty
  a_request_rises_idle :
  assert property (p_request_rises_idle);

  property p_request_falls_after_ack;
    @(posedge pclk) disable iff (!presetn) $fell(
        req
    ) |-> $past(
        ack_sync, 2
    );
  endproperty
  a_request_falls_after_ack :
  assert property (p_request_falls_after_ack);

  // ---------------------------------------------------------------------------
  // Core side of the crossing
  // ---------------------------------------------------------------------------
  property p_ack_inside_active;
    @(posedge clk) ack |-> active;
  endproperty
  a_ack_inside_active :
  assert property (p_ack_inside_active);

  property p_response_stable;
    @(posedge clk) ack && $past(
        ack
    ) |-> $stable(
        {error, rdata}
    );
  endproperty
  a_response_stable :
  assert property (p_response_stable);

  // $past has no history in the first cycle after power-up
  logic core_started;
  initial core_started = 1'b0;
  always @(posedge clk) core_started <= 1'b1;

  property p_error_carries_no_data;
    @(posedge clk) core_started && $rose(
        ack
    ) && error |-> rdata == 32'd0;
  endproperty
  a_error_carries_no_data :
  assert property (p_error_carries_no_data);

  // Both domains start from an unknown or random state, so the crossing is
  // checked once each has been through its first reset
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

  property p_access_pulse;
    @(posedge clk) disable iff (!rst_n) access_valid |=> !access_valid;
  endproperty
  a_access_pulse :
  assert property (p_access_pulse);

  property p_access_after_init;
    @(posedge clk) disable iff (!rst_n) access_valid |-> units_init_done;
  endproperty
  a_access_after_init :
  assert property (p_access_after_init);

  property p_target_answers_in_wait;
    @(posedge clk) disable iff (!rst_n) target_valid != 3'b000 |-> active && !ack;
  endproperty
  a_target_answers_in_wait :
  assert property (p_target_answers_in_wait);

  // ---------------------------------------------------------------------------
  // Commit length
  // ---------------------------------------------------------------------------
  int commit_cycles;
  always @(posedge clk) begin
    if (!rst_n || !commit_busy) commit_cycles <= 0;
    else commit_cycles <= commit_cycles + 1;
  end

  property p_commit_bounded;
    @(posedge clk) disable iff (!rst_n) commit_cycles <= NUM_QUEUES + 16;
  endproperty
  a_commit_bounded :
  assert property (p_commit_bounded);

  // ---------------------------------------------------------------------------
  // Drop counter memory
  // ---------------------------------------------------------------------------
  function automatic logic acc_near_wrap(input logic [NUM_ACCS*ACC_W-1:0] flat);
    for (int i = 0; i < NUM_ACCS; i++) begin
      if (flat[i*ACC_W+:ACC_W] >= {ACC_W{1'b1}} - 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  property p_accumulators_hold;
    @(posedge clk) disable iff (!rst_n) !acc_near_wrap(
        acc_flat
    );
  endproperty
  a_accumulators_hold :
  assert property (p_accumulators_hold);

  property p_no_read_of_written_word;
    @(posedge clk) disable iff (!rst_n) ram_rd_en && ram_wr_en |-> ram_rd_addr != ram_wr_addr;
  endproperty
  a_no_read_of_written_word :
  assert property (p_no_read_of_written_word);

endmodule

bind ick_registers ick_registers_checker #(
    .NUM_QUEUES(NUM_QUEUES),
    .ACC_W     (QUEUE_W + 2),
    .NUM_ACCS  (NUM_QUEUES * 8),
    .ADDR_W    (QUEUE_W)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .pclk           (pclk),
    .presetn        (presetn),
    .psel           (s_apb_psel),
    .penable        (s_apb_penable),
    .pready         (s_apb_pready),
    .pslverr        (s_apb_pslverr),
    .prdata         (s_apb_prdata),
    .req            (apb_req),
    .request        ({apb_write, apb_strb, apb_wdata, apb_addr}),
    .active_sync    (u_apb_slave.active_sync),
    .ack_sync       (u_apb_slave.ack_sync),
    .ack            (ack_reg),
    .active         (active_reg),
    .rdata          (rdata_reg),
    .error          (error_reg),
    .access_valid   (access_valid_reg),
    .target_valid   (target_valid),
    .units_init_done(units_init_done),
    .commit_busy    (commit_busy),
    .acc_flat       (u_drops.acc_flat),
    .ram_wr_en      (u_drops.u_counter_ram.wr_en),
    .ram_wr_addr    (u_drops.u_counter_ram.wr_addr),
    .ram_rd_en      (u_drops.u_counter_ram.rd_en),
    .ram_rd_addr    (u_drops.u_counter_ram.rd_addr)
);
