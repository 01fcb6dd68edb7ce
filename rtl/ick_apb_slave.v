// =============================================================================
// ick_apb_slave.v : APB4 slave and request side of the crossing
// =============================================================================
`include "ick_defs.vh"

module ick_apb_slave #(
    `include "ick_params.vh"
) (
    input  wire                       pclk,
    input  wire                       presetn,
    input  wire                       s_apb_psel,
    // A transfer is taken from its setup phase, and PREADY rises only after
    // PENABLE has, so PENABLE itself is not needed
    // verilator lint_off UNUSEDSIGNAL
    input  wire                       s_apb_penable,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                       s_apb_pwrite,
    input  wire [`ICK_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,
    output wire                       req,
    output wire [`ICK_APB_ADDR_W-1:0] req_addr,
    output wire [               31:0] req_wdata,
    output wire [                3:0] req_strb,
    output wire                       req_write,
    input  wire                       core_ack,
    input  wire                       core_active,
    input  wire [               31:0] core_rdata,
    input  wire                       core_error
);

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_REQUEST = 2'd1;
  localparam [STATE_W-1:0] ST_CAPTURE = 2'd2;
  localparam [STATE_W-1:0] ST_COMPLETE = 2'd3;

  // The core may still be busy with a request raised just before presetn, and
  // its busy level needs a few cycles to cross, so the first request after a
  // reset waits this many cycles before trusting core_active.
  localparam SETTLE_CYCLES = 6;
  localparam SETTLE_W = 3;

  // ---------------------------------------------------------------------------
  // APB reset
  // ---------------------------------------------------------------------------
  // presetn is registered on entry and the domain is reset from the copy, one
  // cycle late. No transfer starts or completes at the first edge at which
  // presetn is low, so the outputs still fall at that edge and no request
  // raised then reaches the core after the reset.
  reg presetn_reg;

  always @(posedge pclk) presetn_reg <= presetn;

  // ---------------------------------------------------------------------------
  // Core handshake synchronizers
  // ---------------------------------------------------------------------------
  wire        ack_sync;
  wire        active_sync;
  wire [31:0] rdata_sync;
  wire        error_sync;

  ick_sync #(
      .WIDTH (2),
      .STAGES(2)
  ) u_sync_ack (
      .clk  (pclk),
      .rst_n(presetn_reg),
      .d    ({core_active, core_ack}),
      .q    ({active_sync, ack_sync})
  );

  // Response payload is stable from the ack edge and is sampled one cycle
  // after ack_sync rises, when every bit has settled.
  ick_sync #(
      .WIDTH (33),
      .STAGES(2)
  ) u_sync_response (
      .clk  (pclk),
      .rst_n(presetn_reg),
      .d    ({core_error, core_rdata}),
      .q    ({error_sync, rdata_sync})
  );

  // ---------------------------------------------------------------------------
  // Transfer state
  // ---------------------------------------------------------------------------
  reg  [        STATE_W-1:0] state_reg;
  reg  [        STATE_W-1:0] state_next;
  reg  [       SETTLE_W-1:0] settle_reg;
  reg                        req_reg;
  reg  [`ICK_APB_ADDR_W-1:0] addr_reg;
  reg  [               31:0] wdata_reg;
  reg  [                3:0] strb_reg;
  reg                        write_reg;
  reg  [               31:0] prdata_reg;
  reg                        pready_reg;
  reg                        pslverr_reg;

  wire                       settled = (settle_reg == {SETTLE_W{1'b0}});
  wire                       start = s_apb_psel && presetn && settled && !active_sync;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:     if (start) state_next = ST_REQUEST;
      ST_REQUEST:  if (ack_sync) state_next = ST_CAPTURE;
      ST_CAPTURE:  state_next = ST_COMPLETE;
      ST_COMPLETE: state_next = ST_IDLE;
      default:     state_next = ST_IDLE;
    endcase
  end

  always @(posedge pclk) begin
    if (!presetn_reg) begin
      state_reg  <= ST_IDLE;
      settle_reg <= SETTLE_CYCLES[SETTLE_W-1:0];
      req_reg    <= 1'b0;
    end else begin
      state_reg <= state_next;
      if (!settled) settle_reg <= settle_reg - 1'b1;
      if (state_reg == ST_IDLE && start) req_reg <= 1'b1;
      else if (state_reg == ST_CAPTURE) req_reg <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Request payload
  // ---------------------------------------------------------------------------
  // The payload has no reset and changes only when a transfer starts. The core
  // may still be sampling it after an APB reset has cleared req, and the next
  // start waits out the settle count, so the core never sees a torn request.
  always @(posedge pclk) begin
    if (state_reg == ST_IDLE && start) begin
      addr_reg  <= s_apb_paddr;
      wdata_reg <= s_apb_pwdata;
      strb_reg  <= s_apb_pwrite ? s_apb_pstrb : 4'd0;
      write_reg <= s_apb_pwrite;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------
  always @(posedge pclk) begin
    if (!presetn_reg) begin
      prdata_reg  <= 32'd0;
      pready_reg  <= 1'b0;
      pslverr_reg <= 1'b0;
    end else if (state_reg == ST_CAPTURE && presetn) begin
      prdata_reg  <= (write_reg || error_sync) ? 32'd0 : rdata_sync;
      pready_reg  <= 1'b1;
      pslverr_reg <= error_sync;
    end else begin
      prdata_reg  <= 32'd0;
      pready_reg  <= 1'b0;
      pslverr_reg <= 1'b0;
    end
  end

  assign req           = req_reg;
  assign req_addr      = addr_reg;
  assign req_wdata     = wdata_reg;
  assign req_strb      = strb_reg;
  assign req_write     = write_reg;
  assign s_apb_prdata  = prdata_reg;
  assign s_apb_pready  = pready_reg;
  assign s_apb_pslverr = pslverr_reg;

endmodule
