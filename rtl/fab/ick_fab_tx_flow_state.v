// =============================================================================
// ick_fab_tx_flow_state.v : sender flow states, policing and credits
// =============================================================================
`include "ick_fab_defs.vh"

module ick_fab_tx_flow_state #(
    `include "ick_fab_params.vh"
) (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire [                            NODE_W-1:0] cfg_node_id,
    input  wire                                          node_active,
    input  wire [                         NUM_NODES-1:0] cfg_peer_enable,
    input  wire [                            TIME_W-1:0] cfg_quiet_time,
    input  wire [                            TIME_W-1:0] now,
    input  wire [                    `ICK_FAB_LANES-1:0] lane_valid,
    input  wire [             `ICK_FAB_LANES*NODE_W-1:0] lane_dest,
    input  wire [          `ICK_FAB_LANES*NUM_NODES-1:0] lane_dest_hot,
    output reg  [                    `ICK_FAB_LANES-1:0] lane_sent,
    output reg  [`ICK_FAB_LANES*`ICK_FAB_TX_EVENT_W-1:0] lane_kind,
    output reg  [            `ICK_FAB_LANES*COUNT_W-1:0] lane_seq,
    input  wire [                    `ICK_FAB_LANES-1:0] credit_in_valid,
    input  wire [             `ICK_FAB_LANES*NODE_W-1:0] credit_in_src,
    input  wire [            `ICK_FAB_LANES*COUNT_W-1:0] credit_in_limit,
    input  wire [            `ICK_FAB_LANES*COUNT_W-1:0] credit_in_base,
    input  wire [                    `ICK_FAB_LANES-1:0] credit_in_ack,
    input  wire [                    `ICK_FAB_LANES-1:0] credit_in_resync,
    output wire [     NUM_NODES*`ICK_FAB_TX_STATE_W-1:0] flow_state,
    output wire [                 NUM_NODES*COUNT_W-1:0] flow_sent,
    output wire [                         NUM_NODES-1:0] init_start,
    output wire [                         NUM_NODES-1:0] m_credit,
    output wire [                         NUM_NODES-1:0] m_dest_up
);

  localparam LANES = `ICK_FAB_LANES;
  localparam EVENT_W = `ICK_FAB_TX_EVENT_W;
  localparam STATE_W = `ICK_FAB_TX_STATE_W;
  localparam [COUNT_W-1:0] HALF_RANGE = {1'b1, {(COUNT_W - 1) {1'b0}}};

  integer                         lane;
  integer                         index;

  // ===========================================================================
  // Flow registers, gathered from the flows below
  // ===========================================================================
  wire    [NUM_NODES*STATE_W-1:0] state_all;
  wire    [NUM_NODES*COUNT_W-1:0] limit_all;
  wire    [NUM_NODES*COUNT_W-1:0] sent_all;

  // ===========================================================================
  // Policing
  // ===========================================================================
  // Both lanes read their flow at the start of the cycle. When they share a
  // destination and lane 0 is sent, lane 1 numbers after it and needs a
  // second credit.
  reg     [           NODE_W-1:0] dest          [0:LANES-1];
  reg     [          STATE_W-1:0] lane_state    [0:LANES-1];
  reg     [          COUNT_W-1:0] lane_limit    [0:LANES-1];
  reg     [          COUNT_W-1:0] lane_count    [0:LANES-1];
  reg     [          COUNT_W-1:0] credits       [0:LANES-1];
  reg                             same_dest;
  reg                             second_up;
  reg                             second_credit;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      dest[lane]       = lane_dest[lane*NODE_W+:NODE_W];
      lane_state[lane] = {STATE_W{1'b0}};
      lane_limit[lane] = {COUNT_W{1'b0}};
      lane_count[lane] = {COUNT_W{1'b0}};
      for (index = 0; index < NUM_NODES; index = index + 1) begin
        if (lane_dest_hot[lane*NUM_NODES+index]) begin
          lane_state[lane] = lane_state[lane] | state_all[index*STATE_W+:STATE_W];
          lane_limit[lane] = lane_limit[lane] | limit_all[index*COUNT_W+:COUNT_W];
          lane_count[lane] = lane_count[lane] | sent_all[index*COUNT_W+:COUNT_W];
        end
      end
      credits[lane] = lane_limit[lane] - lane_count[lane];
    end
    same_dest = lane_valid[0] && (dest[0] == dest[1]);

    lane_sent[0] = lane_valid[0] && (lane_state[0] == `ICK_FAB_TX_UP) &&
        (credits[0] != {COUNT_W{1'b0}}) && (credits[0] <= HALF_RANGE);
    lane_seq[0+:COUNT_W] = lane_count[0];

    second_up = (lane_state[1] == `ICK_FAB_TX_UP);
    if (same_dest && lane_sent[0]) begin
      second_credit = (credits[1] > 1) && (credits[1] <= HALF_RANGE);
      lane_seq[COUNT_W+:COUNT_W] = lane_count[1] + 1'b1;
    end else begin
      second_credit = (credits[1] != {COUNT_W{1'b0}}) && (credits[1] <= HALF_RANGE);
      lane_seq[COUNT_W+:COUNT_W] = lane_count[1];
    end
    lane_sent[1] = lane_valid[1] && second_up && second_credit;

    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane_sent[lane]) lane_kind[lane*EVENT_W+:EVENT_W] = `ICK_FAB_TX_SENT;
      else if (lane_state[lane] == `ICK_FAB_TX_UP) begin
        lane_kind[lane*EVENT_W+:EVENT_W] = `ICK_FAB_TX_NO_CREDIT;
      end else lane_kind[lane*EVENT_W+:EVENT_W] = `ICK_FAB_TX_FLOW_DOWN;
    end
  end

  // ===========================================================================
  // Received CREDITs, per lane
  // ===========================================================================
  // Each lane compares its limit with the limit of its own flow, and the two
  // lanes with each other for the case of one destination.
  reg [ NODE_W-1:0] credit_src   [0:LANES-1];
  reg [COUNT_W-1:0] credit_limit [0:LANES-1];
  reg [COUNT_W-1:0] credit_base  [0:LANES-1];
  reg [COUNT_W-1:0] ahead        [0:LANES-1];
  reg [  LANES-1:0] raises;
  reg [COUNT_W-1:0] second_ahead;
  reg [COUNT_W-1:0] first_ahead;
  reg               second_newer;
  reg               first_newer;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      credit_src[lane]   = credit_in_src[lane*NODE_W+:NODE_W];
      credit_limit[lane] = credit_in_limit[lane*COUNT_W+:COUNT_W];
      credit_base[lane]  = credit_in_base[lane*COUNT_W+:COUNT_W];
      ahead[lane]        = credit_limit[lane] - limit_all[credit_src[lane]*COUNT_W+:COUNT_W];
      raises[lane]       = (ahead[lane] != {COUNT_W{1'b0}}) && (ahead[lane] <= HALF_RANGE);
    end
    second_ahead = credit_limit[1] - credit_limit[0];
    first_ahead  = credit_limit[0] - credit_limit[1];
    second_newer = (second_ahead != {COUNT_W{1'b0}}) && (second_ahead <= HALF_RANGE);
    first_newer  = (first_ahead != {COUNT_W{1'b0}}) && (first_ahead <= HALF_RANGE);
  end

  // ===========================================================================
  // Per-flow updates
  // ===========================================================================
  wire [NUM_NODES-1:0] up_all;
  wire [NUM_NODES-1:0] pulse_all;
  wire [NUM_NODES-1:0] start_all;

  genvar flow;
  generate
    for (flow = 0; flow < NUM_NODES; flow = flow + 1) begin : g_flow
      reg  [STATE_W-1:0] state_reg;
      reg  [COUNT_W-1:0] limit_reg;
      reg  [COUNT_W-1:0] sent_reg;
      reg  [COUNT_W-1:0] issued_reg;
      reg                up_reg;
      reg                pulse_reg;
      reg                start_reg;
      reg  [ TIME_W-1:0] timer_start_reg;
      reg                timer_done_reg;
      reg  [STATE_W-1:0] state_next;
      reg  [COUNT_W-1:0] limit_next;
      reg  [COUNT_W-1:0] sent_next;
      reg                timer_load;
      wire               pulse_next;
      wire [ TIME_W-1:0] elapsed = now - timer_start_reg;

      // Lanes that carry a CREDIT for this flow
      wire [  LANES-1:0] hit;
      wire [  LANES-1:0] usable;
      wire [  LANES-1:0] ack;
      wire [  LANES-1:0] resync;

      assign hit[0] = credit_in_valid[0] && (credit_src[0] == flow);
      assign hit[1] = credit_in_valid[1] && (credit_src[1] == flow);
      assign usable = hit & ~credit_in_resync;
      assign ack    = usable & credit_in_ack;
      assign resync = hit & credit_in_resync;

      wire [STATE_W-1:0] state = state_reg;
      wire disabled = !cfg_peer_enable[flow] || !node_active || (cfg_node_id == flow);
      wire in_up = (state == `ICK_FAB_TX_UP);
      wire in_wait = (state == `ICK_FAB_TX_WAIT);
      wire in_init = (state == `ICK_FAB_TX_INIT);

      // ACK: the lane with the newer limit carries the base, and the other
      // lane's limit counts when it is newer still
      wire ack_second = ack[1] && (!ack[0] || second_newer);
      wire [COUNT_W-1:0] ack_base = ack_second ? credit_base[1] : credit_base[0];
      wire [COUNT_W-1:0] ack_limit =
          ack_second ? ((usable[0] && first_newer) ? credit_limit[0] : credit_limit[1]) :
                       ((usable[1] && second_newer) ? credit_limit[1] : credit_limit[0]);
      wire ack_taken = (in_init || in_wait) && (ack != {LANES{1'b0}});

      // Raise: the newer of the lanes, if newer than the flow's limit
      wire raise_second = usable[1] && (!usable[0] || second_newer);
      wire raise = raise_second ? raises[1] : (usable[0] && raises[0]);
      wire [COUNT_W-1:0] raise_limit = raise_second ? credit_limit[1] : credit_limit[0];

      assign pulse_next = in_up && (state_next == `ICK_FAB_TX_UP) && (issued_reg != limit_reg);

      always @* begin
        limit_next = limit_reg;
        sent_next  = sent_reg;
        if (ack_taken) begin
          limit_next = ack_limit;
          sent_next  = ack_base;
        end else if ((in_wait || in_up) && raise) begin
          limit_next = raise_limit;
        end
        if (lane_sent[1] && (dest[1] == flow)) sent_next = lane_seq[COUNT_W+:COUNT_W] + 1'b1;
        else if (lane_sent[0] && (dest[0] == flow)) sent_next = lane_seq[0+:COUNT_W] + 1'b1;

        state_next = state;
        timer_load = 1'b0;
        if (disabled) begin
          state_next = `ICK_FAB_TX_DOWN;
          timer_load = 1'b1;
        end else if (in_up && (resync != {LANES{1'b0}})) begin
          state_next = `ICK_FAB_TX_DOWN;
          timer_load = 1'b1;
        end else if (in_init && ack_taken) begin
          state_next = `ICK_FAB_TX_WAIT;
          timer_load = 1'b1;
        end else if ((state == `ICK_FAB_TX_DOWN) && timer_done_reg) begin
          state_next = `ICK_FAB_TX_INIT;
        end else if (in_wait && timer_done_reg) begin
          state_next = `ICK_FAB_TX_UP;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg       <= `ICK_FAB_TX_DOWN;
          limit_reg       <= {COUNT_W{1'b0}};
          sent_reg        <= {COUNT_W{1'b0}};
          timer_start_reg <= {TIME_W{1'b0}};
          timer_done_reg  <= 1'b0;
          up_reg          <= 1'b0;
          pulse_reg       <= 1'b0;
          start_reg       <= 1'b0;
        end else begin
          state_reg <= state_next;
          limit_reg <= limit_next;
          sent_reg  <= sent_next;
          up_reg    <= (state_next == `ICK_FAB_TX_UP);
          start_reg <= (state_next == `ICK_FAB_TX_INIT) && !in_init;

          // Timer of the quiet time in DOWN and of the wait in WAIT. An
          // elapsed time of zero never ends it, so the first cycle after
          // reset counts like the cycle after a load.
          if (timer_load) begin
            timer_start_reg <= now;
            timer_done_reg  <= 1'b0;
          end else if ((elapsed >= cfg_quiet_time) && (elapsed != {TIME_W{1'b0}})) begin
            timer_done_reg <= 1'b1;
          end

          pulse_reg <= pulse_next;
        end
      end

      // Pulses owed are limit - issued, counted only while the flow stays UP,
      // and issued restarts from sent on every entry to UP. No cell is sent
      // in WAIT, so the entry value skips the policing writes.
      always @(posedge clk) begin
        if (in_wait && (state_next == `ICK_FAB_TX_UP))
          issued_reg <= ack_taken ? ack_base : sent_reg;
        else if (pulse_next) issued_reg <= issued_reg + 1'b1;
      end

      assign state_all[flow*STATE_W+:STATE_W] = state_reg;
      assign limit_all[flow*COUNT_W+:COUNT_W] = limit_reg;
      assign sent_all[flow*COUNT_W+:COUNT_W]  = sent_reg;
      assign up_all[flow]                     = up_reg;
      assign pulse_all[flow]                  = pulse_reg;
      assign start_all[flow]                  = start_reg;
    end
  endgenerate

  assign flow_state = state_all;
  assign flow_sent  = sent_all;
  assign init_start = start_all;
  assign m_credit   = pulse_all;
  assign m_dest_up  = up_all;

endmodule
