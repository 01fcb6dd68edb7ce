// =============================================================================
// ick_apb_slave_checker.sv : crossing assertions bound into the APB slave
// =============================================================================
// Left out of the gate-level run, whose netlist has no APB slave to bind into
`ifndef ICK_GATES
`include "ick_defs.vh"

module ick_apb_slave_checker (
    input logic                       pclk,
    input logic                       req,
    input logic [`ICK_APB_ADDR_W-1:0] req_addr,
    input logic [               31:0] req_wdata,
    input logic [                3:0] req_strb,
    input logic                       req_write
);

  localparam PAYLOAD_W = `ICK_APB_ADDR_W + 37;

  logic [PAYLOAD_W-1:0] payload;
  assign payload = {req_write, req_strb, req_wdata, req_addr};

  // No request reaches the core before the first one is raised
  logic request_seen;
  initial request_seen = 1'b0;
  always @(posedge pclk) if (req === 1'b1) request_seen <= 1'b1;

  // ---------------------------------------------------------------------------
  // Request payload
  // ---------------------------------------------------------------------------
  // The core takes the payload up to three core cycles after req rises, and
  // may do so after an APB reset has cleared req. The payload may therefore
  // change only as a new request is raised, and the property is not disabled
  // by presetn.
  property p_payload_changes_with_request;
    @(posedge pclk) request_seen && $changed(
        payload
    ) |-> $rose(
        req
    );
  endproperty
  a_payload_changes_with_request :
  assert property (p_payload_changes_with_request)
  else $error("request payload changed with no new request: req %b, payload 0x%h", req, payload);

endmodule

bind ick_apb_slave ick_apb_slave_checker u_crossing_checker (
    .pclk     (pclk),
    .req      (req),
    .req_addr (req_addr),
    .req_wdata(req_wdata),
    .req_strb (req_strb),
    .req_write(req_write)
);
`endif
