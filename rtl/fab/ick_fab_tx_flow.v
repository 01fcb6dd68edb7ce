// =============================================================================
// ick_fab_tx_flow.v : transmit lanes, policing and sender flows
// =============================================================================
`include "ick_fab_defs.vh"

module ick_fab_tx_flow #(
    `include "ick_fab_params.vh"
) (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire [                            NODE_W-1:0] cfg_node_id,
    input  wire                                          node_active,
    input  wire [                         NUM_NODES-1:0] cfg_peer_enable,
    input  wire [                            TIME_W-1:0] cfg_quiet_time,
    input  wire [                            TIME_W-1:0] cfg_refresh_period,
    input  wire [                           COUNT_W-1:0] cfg_status_step,
    input  wire [                    `ICK_FAB_LANES-1:0] s_tx_valid,
    output wire [                    `ICK_FAB_LANES-1:0] s_tx_ready,
    input  wire [             `ICK_FAB_LANES*NODE_W-1:0] s_tx_dest,
    input  wire [                    `ICK_FAB_LANES-1:0] s_tx_eop,
    input  wire [             `ICK_FAB_LANES*DATA_W-1:0] s_tx_data,
    output wire [                         NUM_NODES-1:0] m_credit,
    output wire [                         NUM_NODES-1:0] m_dest_up,
    input  wire                                          s_backlog_valid,
    input  wire [                            NODE_W-1:0] s_backlog_dest,
    input  wire [                         BACKLOG_W-1:0] s_backlog_cells,
    input  wire [                    `ICK_FAB_LANES-1:0] credit_in_valid,
    input  wire [             `ICK_FAB_LANES*NODE_W-1:0] credit_in_src,
    input  wire [            `ICK_FAB_LANES*COUNT_W-1:0] credit_in_limit,
    input  wire [            `ICK_FAB_LANES*COUNT_W-1:0] credit_in_base,
    input  wire [                    `ICK_FAB_LANES-1:0] credit_in_ack,
    input  wire [                    `ICK_FAB_LANES-1:0] credit_in_resync,
    output wire [                    `ICK_FAB_LANES-1:0] cell_valid,
    output wire [             `ICK_FAB_LANES*NODE_W-1:0] cell_dest,
    output wire [            `ICK_FAB_LANES*COUNT_W-1:0] cell_seq,
    output wire [                    `ICK_FAB_LANES-1:0] cell_eop,
    output wire [             `ICK_FAB_LANES*DATA_W-1:0] cell_data,
    input  wire [                `ICK_FAB_TX_ROOM_W-1:0] cell_room,
    output wire                                          status_msg_valid,
    input  wire                                          status_msg_ready,
    output wire [                            NODE_W-1:0] status_msg_dest,
    output wire [                           COUNT_W-1:0] status_msg_number,
    output wire [                           COUNT_W-1:0] status_msg_sent,
    output wire [                         BACKLOG_W-1:0] status_msg_backlog,
    output wire                                          status_msg_init,
    output wire [                    `ICK_FAB_LANES-1:0] tx_event_valid,
    output wire [             `ICK_FAB_LANES*NODE_W-1:0] tx_event_dest,
    output wire [`ICK_FAB_LANES*`ICK_FAB_TX_EVENT_W-1:0] tx_event_kind,
    output wire [     NUM_NODES*`ICK_FAB_TX_STATE_W-1:0] tx_flow_state
);

  localparam LANES = `ICK_FAB_LANES;
  localparam EVENT_W = `ICK_FAB_TX_EVENT_W;
  localparam STATE_W = `ICK_FAB_TX_STATE_W;
  localparam ROOM_W = `ICK_FAB_TX_ROOM_W;
  localparam AVAIL_W = ROOM_W + 1;
  localparam [AVAIL_W-1:0] CELLS_ONE = 1;
  localparam [AVAIL_W-1:0] CELLS_TWO = 2;
  localparam [NUM_NODES-1:0] FIRST_HOT = 1;

  // ===========================================================================
  // Shared time base
  // ===========================================================================
  // Every flow timer stores its start on this counter and compares the
  // elapsed time each cycle.
  reg [TIME_W-1:0] now_reg;

  always @(posedge clk) begin
    if (!rst_n) now_reg <= {TIME_W{1'b0}};
    else now_reg <= now_reg + 1'b1;
  end

  // ===========================================================================
  // Lane registers
  // ===========================================================================
  reg  [          LANES-1:0] ready_reg;
  reg  [          LANES-1:0] lane_valid_reg;
  reg  [   LANES*NODE_W-1:0] lane_dest_reg;
  reg  [LANES*NUM_NODES-1:0] lane_hot_reg;
  reg  [          LANES-1:0] lane_eop_reg;
  reg  [   LANES*DATA_W-1:0] lane_data_reg;
  wire [          LANES-1:0] taken = s_tx_valid & ready_reg;

  always @(posedge clk) begin
    if (!rst_n) lane_valid_reg <= {LANES{1'b0}};
    else lane_valid_reg <= taken;
  end

  always @(posedge clk) begin
    lane_dest_reg <= s_tx_dest;
    lane_eop_reg  <= s_tx_eop;
    lane_data_reg <= s_tx_data;
  end

  // The destination is also kept one-hot, so that the policing reads its
  // flow through an AND-OR rather than a decode and a 32-way mux.
  integer hot_lane;

  always @(posedge clk) begin
    for (hot_lane = 0; hot_lane < LANES; hot_lane = hot_lane + 1) begin
      lane_hot_reg[hot_lane*NUM_NODES+:NUM_NODES] <=
          FIRST_HOT << s_tx_dest[hot_lane*NODE_W+:NODE_W];
    end
  end

  // ===========================================================================
  // Lane ready
  // ===========================================================================
  // Cells taken now reach the queue two cycles later and the cells being
  // policed one cycle later, so both are taken off the room seen now before
  // the lanes open for the next cycle.
  wire [AVAIL_W-1:0] pipeline_cells =
      {{(AVAIL_W - 2) {1'b0}}, ({1'b0, lane_valid_reg[0]} + {1'b0, lane_valid_reg[1]})} +
      {{(AVAIL_W - 2) {1'b0}}, ({1'b0, taken[0]} + {1'b0, taken[1]})};
  wire [AVAIL_W-1:0] room = {1'b0, cell_room};
  wire room_two = (room >= pipeline_cells + CELLS_TWO);
  wire room_one = (room >= pipeline_cells + CELLS_ONE);

  always @(posedge clk) begin
    if (!rst_n) ready_reg <= {LANES{1'b0}};
    else ready_reg <= {room_two, room_one};
  end

  assign s_tx_ready = ready_reg;

  // ===========================================================================
  // Received CREDITs
  // ===========================================================================
  // CREDITs are registered on entry. The limit compare through the 32-way
  // destination mux does not fit behind the unit's input budget.
  reg [        LANES-1:0] credit_valid_reg;
  reg [ LANES*NODE_W-1:0] credit_src_reg;
  reg [LANES*COUNT_W-1:0] credit_limit_reg;
  reg [LANES*COUNT_W-1:0] credit_base_reg;
  reg [        LANES-1:0] credit_ack_reg;
  reg [        LANES-1:0] credit_resync_reg;

  always @(posedge clk) begin
    if (!rst_n) credit_valid_reg <= {LANES{1'b0}};
    else credit_valid_reg <= credit_in_valid;
  end

  always @(posedge clk) begin
    credit_src_reg    <= credit_in_src;
    credit_limit_reg  <= credit_in_limit;
    credit_base_reg   <= credit_in_base;
    credit_ack_reg    <= credit_in_ack;
    credit_resync_reg <= credit_in_resync;
  end

  // ===========================================================================
  // Flow states, policing and credits
  // ===========================================================================
  wire [            LANES-1:0] lane_sent;
  wire [    LANES*EVENT_W-1:0] lane_kind;
  wire [    LANES*COUNT_W-1:0] lane_seq;
  wire [NUM_NODES*STATE_W-1:0] flow_state;
  wire [NUM_NODES*COUNT_W-1:0] flow_sent;
  wire [        NUM_NODES-1:0] init_start;

  ick_fab_tx_flow_state #(
      .NUM_NODES(NUM_NODES),
      .NUM_LINKS(NUM_LINKS),
      .WINDOW   (WINDOW),
      .DATA_W   (DATA_W)
  ) u_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_node_id     (cfg_node_id),
      .node_active     (node_active),
      .cfg_peer_enable (cfg_peer_enable),
      .cfg_quiet_time  (cfg_quiet_time),
      .now             (now_reg),
      .lane_valid      (lane_valid_reg),
      .lane_dest       (lane_dest_reg),
      .lane_dest_hot   (lane_hot_reg),
      .lane_sent       (lane_sent),
      .lane_kind       (lane_kind),
      .lane_seq        (lane_seq),
      .credit_in_valid (credit_valid_reg),
      .credit_in_src   (credit_src_reg),
      .credit_in_limit (credit_limit_reg),
      .credit_in_base  (credit_base_reg),
      .credit_in_ack   (credit_ack_reg),
      .credit_in_resync(credit_resync_reg),
      .flow_state      (flow_state),
      .flow_sent       (flow_sent),
      .init_start      (init_start),
      .m_credit        (m_credit),
      .m_dest_up       (m_dest_up)
  );

  assign tx_flow_state = flow_state;

  // ===========================================================================
  // Cells to link transmit
  // ===========================================================================
  assign cell_valid = lane_sent;
  assign cell_dest = lane_dest_reg;
  assign cell_seq = lane_seq;
  assign cell_eop = lane_eop_reg;
  assign cell_data = lane_data_reg;

  // ===========================================================================
  // Lane outcomes
  // ===========================================================================
  reg     [        LANES-1:0] event_valid_reg;
  reg     [ LANES*NODE_W-1:0] event_dest_reg;
  reg     [LANES*EVENT_W-1:0] event_kind_reg;
  reg     [LANES*COUNT_W-1:0] sent_value_reg;
  reg     [        LANES-1:0] sent_valid_reg;
  integer                     lane;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_valid_reg <= {LANES{1'b0}};
      sent_valid_reg  <= {LANES{1'b0}};
    end else begin
      event_valid_reg <= lane_valid_reg;
      sent_valid_reg  <= lane_sent;
    end
  end

  always @(posedge clk) begin
    event_dest_reg <= lane_dest_reg;
    event_kind_reg <= lane_kind;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      sent_value_reg[lane*COUNT_W+:COUNT_W] <= lane_seq[lane*COUNT_W+:COUNT_W] + 1'b1;
    end
  end

  assign tx_event_valid = event_valid_reg;
  assign tx_event_dest  = event_dest_reg;
  assign tx_event_kind  = event_kind_reg;

  // ===========================================================================
  // Backlog and STATUS messages
  // ===========================================================================
  ick_fab_tx_flow_status #(
      .NUM_NODES(NUM_NODES),
      .NUM_LINKS(NUM_LINKS),
      .WINDOW   (WINDOW),
      .DATA_W   (DATA_W)
  ) u_status (
      .clk               (clk),
      .rst_n             (rst_n),
      .node_active       (node_active),
      .cfg_refresh_period(cfg_refresh_period),
      .cfg_status_step   (cfg_status_step),
      .now               (now_reg),
      .flow_state        (flow_state),
      .flow_sent         (flow_sent),
      .init_start        (init_start),
      .sent_valid        (sent_valid_reg),
      .sent_dest         (event_dest_reg),
      .sent_value        (sent_value_reg),
      .s_backlog_valid   (s_backlog_valid),
      .s_backlog_dest    (s_backlog_dest),
      .s_backlog_cells   (s_backlog_cells),
      .status_msg_valid  (status_msg_valid),
      .status_msg_ready  (status_msg_ready),
      .status_msg_dest   (status_msg_dest),
      .status_msg_number (status_msg_number),
      .status_msg_sent   (status_msg_sent),
      .status_msg_backlog(status_msg_backlog),
      .status_msg_init   (status_msg_init)
  );

endmodule
