// =============================================================================
// ick_fab_tx_flow_checker.sv : bound assertions for the transmit flows
// =============================================================================
`include "ick_fab_defs.vh"

// The unit's checkers share one file, so the module names differ from it
/* verilator lint_off DECLFILENAME */

module ick_fab_tx_flow_checker #(
    `include "ick_fab_params.vh"
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          node_active,
    input logic [                    `ICK_FAB_LANES-1:0] s_tx_valid,
    input logic [                    `ICK_FAB_LANES-1:0] s_tx_ready,
    input logic [             `ICK_FAB_LANES*NODE_W-1:0] s_tx_dest,
    input logic [                    `ICK_FAB_LANES-1:0] s_tx_eop,
    input logic [             `ICK_FAB_LANES*DATA_W-1:0] s_tx_data,
    input logic [                         NUM_NODES-1:0] m_credit,
    input logic [                         NUM_NODES-1:0] m_dest_up,
    input logic [                    `ICK_FAB_LANES-1:0] lane_valid_reg,
    input logic [                    `ICK_FAB_LANES-1:0] cell_valid,
    input logic [             `ICK_FAB_LANES*NODE_W-1:0] cell_dest,
    input logic [            `ICK_FAB_LANES*COUNT_W-1:0] cell_seq,
    input logic [                `ICK_FAB_TX_ROOM_W-1:0] cell_room,
    input logic                                          status_msg_valid,
    input logic                                          status_msg_ready,
    input logic [                            NODE_W-1:0] status_msg_dest,
    input logic [                           COUNT_W-1:0] status_msg_number,
    input logic [                           COUNT_W-1:0] status_msg_sent,
    input logic [                         BACKLOG_W-1:0] status_msg_backlog,
    input logic                                          status_msg_init,
    input logic [                    `ICK_FAB_LANES-1:0] tx_event_valid,
    input logic [`ICK_FAB_LANES*`ICK_FAB_TX_EVENT_W-1:0] tx_event_kind,
    input logic [     NUM_NODES*`ICK_FAB_TX_STATE_W-1:0] tx_flow_state
);

  localparam LANES = `ICK_FAB_LANES;
  localparam EVENT_W = `ICK_FAB_TX_EVENT_W;
  localparam STATE_W = `ICK_FAB_TX_STATE_W;

  // ===========================================================================
  // Transmit lanes
  // ===========================================================================
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assert property (@(posedge clk) disable iff (!rst_n)
          s_tx_valid[lane] && !s_tx_ready[lane] |=> s_tx_valid[lane] && $stable(
          {s_tx_dest[lane*NODE_W+:NODE_W], s_tx_eop[lane], s_tx_data[lane*DATA_W+:DATA_W]}
      ))
      else $error("transmit lane %0d cell withdrawn or changed before ready", lane);

      assert property (@(posedge clk) disable iff (!rst_n)
          s_tx_valid[lane] && s_tx_ready[lane] |=> lane_valid_reg[lane])
      else $error("transmit lane %0d cell taken but not policed", lane);

      assert property (@(posedge clk) disable iff (!rst_n)
          lane_valid_reg[lane] |=> tx_event_valid[lane])
      else $error("transmit lane %0d handshake without an event", lane);

      assert property (@(posedge clk) disable iff (!rst_n)
          !lane_valid_reg[lane] |=> !tx_event_valid[lane])
      else $error("transmit lane %0d event without a handshake", lane);

      assert property (@(posedge clk) disable iff (!rst_n)
          cell_valid[lane] |-> lane_valid_reg[lane])
      else $error("cell lane %0d valid without a policed cell", lane);

      assert property (@(posedge clk) disable iff (!rst_n)
          lane_valid_reg[lane] |=> (tx_event_kind[lane*EVENT_W+:EVENT_W] == `ICK_FAB_TX_SENT) ==
          $past(
          cell_valid[lane]
      ))
      else $error("cell lane %0d outcome differs from its event", lane);
    end
  endgenerate

  assert property (@(posedge clk) disable iff (!rst_n) $countones(cell_valid) <= cell_room)
  else $error("%0d cells presented with room for %0d", $countones(cell_valid), cell_room);

  assert property (@(posedge clk) disable iff (!rst_n)
      (cell_valid == 2'b11) && (cell_dest[0+:NODE_W] == cell_dest[NODE_W+:NODE_W]) |->
      (cell_seq[COUNT_W+:COUNT_W] == cell_seq[0+:COUNT_W] + 1'b1))
  else $error("two cells to one destination without consecutive numbers");

  assert property (@(posedge clk) disable iff (!rst_n) s_tx_ready[1] |-> s_tx_ready[0])
  else $error("lane 1 ready while lane 0 is not");

  // ===========================================================================
  // Credits and flow states
  // ===========================================================================
  assert property (@(posedge clk) disable iff (!rst_n) (m_credit & ~m_dest_up) == '0)
  else $error("credit pulse for destinations %h that are not up", m_credit & ~m_dest_up);

  // Each flow moves DOWN, INIT, WAIT, UP in order, or falls to DOWN
  function automatic logic step_legal(input logic [STATE_W-1:0] before_step,
                                      input logic [STATE_W-1:0] after_step);
    return (after_step == before_step) || (after_step == `ICK_FAB_TX_DOWN) ||
        ((before_step == `ICK_FAB_TX_DOWN) && (after_step == `ICK_FAB_TX_INIT)) ||
        ((before_step == `ICK_FAB_TX_INIT) && (after_step == `ICK_FAB_TX_WAIT)) ||
        ((before_step == `ICK_FAB_TX_WAIT) && (after_step == `ICK_FAB_TX_UP));
  endfunction

  logic [NUM_NODES*STATE_W-1:0] state_prev_reg;
  logic                         history_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) history_reg <= 1'b0;
    else history_reg <= 1'b1;
    state_prev_reg <= tx_flow_state;
  end

  // Fields are read from the ports inline, because a wire declared in the
  // loop is not sampled at the clock edge by every simulator
  genvar flow;
  generate
    for (flow = 0; flow < NUM_NODES; flow = flow + 1) begin : g_flow
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dest_up[flow] == (tx_flow_state[flow*STATE_W+:STATE_W] == `ICK_FAB_TX_UP))
      else $error("destination %0d up differs from its flow state", flow);

      assert property (@(posedge clk) disable iff (!rst_n) history_reg |-> step_legal(
          state_prev_reg[flow*STATE_W+:STATE_W], tx_flow_state[flow*STATE_W+:STATE_W]
      ))
      else
        $error(
            "flow %0d moved from state %0d to %0d",
            flow,
            state_prev_reg[flow*STATE_W+:STATE_W],
            tx_flow_state[flow*STATE_W+:STATE_W]
        );
    end
  endgenerate

  // ===========================================================================
  // STATUS output
  // ===========================================================================
  // A STATUS is withdrawn without ready only when the node stops being active
  assert property (@(posedge clk) disable iff (!rst_n)
      status_msg_valid && !status_msg_ready && node_active |=> status_msg_valid && $stable(
      {status_msg_dest, status_msg_number, status_msg_sent, status_msg_backlog, status_msg_init}
  ))
  else $error("STATUS withdrawn or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) !node_active |=> !status_msg_valid)
  else $error("STATUS held or chosen while the node is not active");

  // ===========================================================================
  // Reset
  // ===========================================================================
  assert property (@(posedge clk) !rst_n |=> (s_tx_ready == '0) && (m_credit == '0) &&
      (m_dest_up == '0) && (cell_valid == '0) && !status_msg_valid && (tx_event_valid == '0))
  else $error("transmit flows active after a reset cycle");

endmodule

bind ick_fab_tx_flow ick_fab_tx_flow_checker #(
    .NUM_NODES(NUM_NODES),
    .NUM_LINKS(NUM_LINKS),
    .WINDOW   (WINDOW),
    .DATA_W   (DATA_W)
) u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .node_active       (node_active),
    .s_tx_valid        (s_tx_valid),
    .s_tx_ready        (s_tx_ready),
    .s_tx_dest         (s_tx_dest),
    .s_tx_eop          (s_tx_eop),
    .s_tx_data         (s_tx_data),
    .m_credit          (m_credit),
    .m_dest_up         (m_dest_up),
    .lane_valid_reg    (lane_valid_reg),
    .cell_valid        (cell_valid),
    .cell_dest         (cell_dest),
    .cell_seq          (cell_seq),
    .cell_room         (cell_room),
    .status_msg_valid  (status_msg_valid),
    .status_msg_ready  (status_msg_ready),
    .status_msg_dest   (status_msg_dest),
    .status_msg_number (status_msg_number),
    .status_msg_sent   (status_msg_sent),
    .status_msg_backlog(status_msg_backlog),
    .status_msg_init   (status_msg_init),
    .tx_event_valid    (tx_event_valid),
    .tx_event_kind     (tx_event_kind),
    .tx_flow_state     (tx_flow_state)
);

// =============================================================================
// Counts of each flow
// =============================================================================
module ick_fab_tx_flow_state_checker #(
    `include "ick_fab_params.vh"
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [                       NODE_W-1:0] cfg_node_id,
    input logic [NUM_NODES*`ICK_FAB_TX_STATE_W-1:0] state_all,
    input logic [            NUM_NODES*COUNT_W-1:0] limit_all,
    input logic [            NUM_NODES*COUNT_W-1:0] sent_all
);

  localparam STATE_W = `ICK_FAB_TX_STATE_W;
  localparam [COUNT_W-1:0] HALF_RANGE = {1'b1, {(COUNT_W - 1) {1'b0}}};

  function automatic logic within_limit(input logic [COUNT_W-1:0] limit,
                                        input logic [COUNT_W-1:0] sent);
    logic [COUNT_W-1:0] credits;
    credits = limit - sent;
    return credits <= HALF_RANGE;
  endfunction

  logic [NUM_NODES-1:0] up_prev_reg;
  logic [NUM_NODES-1:0] own_prev_reg;

  always_ff @(posedge clk) begin
    for (int index = 0; index < NUM_NODES; index++) begin
      up_prev_reg[index]  <= (state_all[index*STATE_W+:STATE_W] == `ICK_FAB_TX_UP);
      own_prev_reg[index] <= (cfg_node_id == NODE_W'(index));
    end
  end

  // Fields are read from the ports inline, because a wire declared in the
  // loop is not sampled at the clock edge by every simulator
  genvar flow;
  generate
    for (flow = 0; flow < NUM_NODES; flow = flow + 1) begin : g_flow
      // The window invariant at the sender: sent never passes the limit
      assert property (@(posedge clk) disable iff (!rst_n)
          up_prev_reg[flow] && (state_all[flow*STATE_W+:STATE_W] == `ICK_FAB_TX_UP) |->
          within_limit(
          limit_all[flow*COUNT_W+:COUNT_W], sent_all[flow*COUNT_W+:COUNT_W]
      ))
      else $error("flow %0d sent count past its limit", flow);

      assert property (@(posedge clk) disable iff (!rst_n)
          own_prev_reg[flow] && (cfg_node_id == flow) |->
          (state_all[flow*STATE_W+:STATE_W] == `ICK_FAB_TX_DOWN))
      else $error("flow %0d to the node itself left DOWN", flow);
    end
  endgenerate

endmodule

bind ick_fab_tx_flow_state ick_fab_tx_flow_state_checker #(
    .NUM_NODES(NUM_NODES),
    .NUM_LINKS(NUM_LINKS),
    .WINDOW   (WINDOW),
    .DATA_W   (DATA_W)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg_node_id(cfg_node_id),
    .state_all  (state_all),
    .limit_all  (limit_all),
    .sent_all   (sent_all)
);
