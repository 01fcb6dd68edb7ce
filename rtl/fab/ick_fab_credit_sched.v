// =============================================================================
// ick_fab_credit_sched.v : receiver flows, credit grants and CREDIT messages
// =============================================================================
`include "ick_fab_defs.vh"

module ick_fab_credit_sched #(
    `include "ick_fab_params.vh"
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      node_active,
    input  wire [                     NUM_NODES-1:0] cfg_peer_enable,
    input  wire [                     QUANTUM_W-1:0] cfg_quantum,
    input  wire [            NUM_NODES*WEIGHT_W-1:0] cfg_weight,
    input  wire [                        RATE_W-1:0] cfg_rate,
    input  wire [                       DEPTH_W-1:0] cfg_bucket_depth,
    input  wire [                        TIME_W-1:0] cfg_refresh_period,
    input  wire                                      status_in_valid,
    input  wire [                        NODE_W-1:0] status_in_src,
    input  wire [                       COUNT_W-1:0] status_in_number,
    input  wire [                       COUNT_W-1:0] status_in_sent,
    input  wire [                     BACKLOG_W-1:0] status_in_backlog,
    input  wire                                      status_in_init,
    input  wire [                `ICK_FAB_LANES-1:0] free_valid,
    input  wire [         `ICK_FAB_LANES*NODE_W-1:0] free_src,
    input  wire                                      skip_valid,
    input  wire [                        NODE_W-1:0] skip_src,
    input  wire [                `ICK_FAB_LANES-1:0] drop_valid,
    input  wire [         `ICK_FAB_LANES*NODE_W-1:0] drop_src,
    input  wire [`ICK_FAB_LANES*`ICK_FAB_DROP_W-1:0] drop_cause,
    input  wire                                      flushed_valid,
    input  wire [                        NODE_W-1:0] flushed_src,
    input  wire [                       COUNT_W-1:0] flushed_expected,
    output wire [                     NUM_NODES-1:0] rx_flow_up,
    output wire                                      flush_valid,
    output wire [                        NODE_W-1:0] flush_src,
    output wire                                      sent_valid,
    output wire [                        NODE_W-1:0] sent_src,
    output wire [                       COUNT_W-1:0] sent_count,
    output wire                                      credit_msg_valid,
    input  wire                                      credit_msg_ready,
    output wire [                        NODE_W-1:0] credit_msg_dest,
    output wire [                       COUNT_W-1:0] credit_msg_limit,
    output wire [                       COUNT_W-1:0] credit_msg_base,
    output wire                                      credit_msg_ack,
    output wire                                      credit_msg_resync,
    output wire                                      status_down_valid,
    output wire [                        NODE_W-1:0] status_down_src
);

  localparam L = `ICK_FAB_LANES;
  localparam DROP_W = `ICK_FAB_DROP_W;
  localparam FRAC_W = `ICK_FAB_RATE_FRAC_W;
  localparam DEMAND_W = COUNT_W + 2;
  localparam REFILL_W = QUANTUM_W + WEIGHT_W;
  localparam DEFICIT_W = REFILL_W + 1;
  localparam TOKEN_W = DEPTH_W + FRAC_W;
  localparam AGE_W = 2;
  localparam SIZE_W = (OCC_W > QUANTUM_W) ? OCC_W : QUANTUM_W;
  localparam [QUANTUM_W-1:0] MIN_QUANTUM = 4;
  localparam [RATE_W-1:0] FULL_RATE = 2 << FRAC_W;
  localparam [COUNT_W-1:0] WINDOW_COUNT = WINDOW[COUNT_W-1:0];
  localparam [OCC_W-1:0] WINDOW_ROOM = WINDOW[OCC_W-1:0];
  localparam [COUNT_W-1:0] HALF_RANGE = 1 << (COUNT_W - 1);
  localparam [AGE_W-1:0] RESYNC_HOLD = 2;
  localparam [NUM_NODES-1:0] FIRST_HOT = 1;

  integer                           source;
  integer                           lane;

  // ===========================================================================
  // Per-source state
  // ===========================================================================
  reg     [          NUM_NODES-1:0] up_reg;
  reg     [  NUM_NODES*COUNT_W-1:0] granted_reg;
  reg     [    NUM_NODES*OCC_W-1:0] room_reg;
  reg     [ NUM_NODES*DEMAND_W-1:0] demand_reg;
  reg     [  NUM_NODES*COUNT_W-1:0] last_number_reg;
  reg     [NUM_NODES*DEFICIT_W-1:0] deficit_reg;
  reg     [ NUM_NODES*REFILL_W-1:0] refill_reg;
  reg     [NUM_NODES*QUANTUM_W-1:0] size_reg;
  reg     [          NUM_NODES-1:0] eligible_reg;
  reg     [          NUM_NODES-1:0] mark_reg;
  reg     [          NUM_NODES-1:0] ack_reg;
  reg     [          NUM_NODES-1:0] resync_reg;
  reg     [    NUM_NODES*AGE_W-1:0] resync_age_reg;
  reg     [          NUM_NODES-1:0] flush_reg;
  reg     [          NUM_NODES-1:0] restart_reg;

  reg     [          NUM_NODES-1:0] up_next;
  reg     [  NUM_NODES*COUNT_W-1:0] granted_next;
  reg     [    NUM_NODES*OCC_W-1:0] room_next;
  reg     [ NUM_NODES*DEMAND_W-1:0] demand_next;
  reg     [  NUM_NODES*COUNT_W-1:0] last_number_next;
  reg     [NUM_NODES*DEFICIT_W-1:0] deficit_next;
  reg     [NUM_NODES*QUANTUM_W-1:0] size_next;
  reg     [          NUM_NODES-1:0] eligible_next;
  reg     [          NUM_NODES-1:0] mark_next;
  reg     [          NUM_NODES-1:0] ack_next;
  reg     [          NUM_NODES-1:0] resync_next;
  reg     [    NUM_NODES*AGE_W-1:0] resync_age_next;
  reg     [          NUM_NODES-1:0] flush_next;
  reg     [          NUM_NODES-1:0] restart_next;
  reg     [          NUM_NODES-1:0] positive;
  reg     [          NUM_NODES-1:0] resync_held;

  assign rx_flow_up = up_reg;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  // Peer enables and the node state are registered on entry, because the
  // STATUS stage selects one of them by source on its way to the eligibility
  // bits.
  reg [NUM_NODES-1:0] peer_enable_reg;
  reg                 active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      peer_enable_reg <= {NUM_NODES{1'b0}};
      active_reg      <= 1'b0;
    end else begin
      peer_enable_reg <= cfg_peer_enable;
      active_reg      <= node_active;
    end
  end

  // Frees and skips are registered on entry too, because they reach the
  // eligibility bits through the room
  reg [       L-1:0] free_valid_reg;
  reg [L*NODE_W-1:0] free_src_reg;
  reg                skip_valid_reg;
  reg [  NODE_W-1:0] skip_src_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid_reg <= {L{1'b0}};
      skip_valid_reg <= 1'b0;
    end else begin
      free_valid_reg <= free_valid;
      skip_valid_reg <= skip_valid;
    end
    free_src_reg <= free_src;
    skip_src_reg <= skip_src;
  end

  wire [QUANTUM_W-1:0] quantum_used = (cfg_quantum < MIN_QUANTUM) ? MIN_QUANTUM : cfg_quantum;
  wire [   RATE_W-1:0] rate_used = (cfg_rate > FULL_RATE) ? FULL_RATE : cfg_rate;

  // One multiplier visits the sources in turn for WEIGHT x QUANTUM
  reg  [   NODE_W-1:0] refill_index_reg;
  wire [ WEIGHT_W-1:0] refill_weight = cfg_weight[refill_index_reg*WEIGHT_W+:WEIGHT_W];
  wire [ REFILL_W-1:0] refill_product = quantum_used * refill_weight;

  always @(posedge clk) begin
    if (!rst_n) begin
      refill_index_reg <= {NODE_W{1'b0}};
      refill_reg       <= {NUM_NODES * REFILL_W{1'b0}};
    end else begin
      refill_index_reg <= refill_index_reg + 1'b1;
      refill_reg[refill_index_reg*REFILL_W+:REFILL_W] <= refill_product;
    end
  end

  // ---------------------------------------------------------------------------
  // Refresh ticks
  // ---------------------------------------------------------------------------
  reg  [TIME_W-1:0] refresh_count_reg;
  wire              refresh_tick = (refresh_count_reg <= {{(TIME_W - 1) {1'b0}}, 1'b1});

  always @(posedge clk) begin
    if (!rst_n) refresh_count_reg <= {TIME_W{1'b0}};
    else if (refresh_tick) refresh_count_reg <= cfg_refresh_period;
    else refresh_count_reg <= refresh_count_reg - 1'b1;
  end

  // ===========================================================================
  // STATUS stage
  // ===========================================================================
  reg                 status_valid_reg;
  reg [   NODE_W-1:0] status_src_reg;
  reg [  COUNT_W-1:0] status_number_reg;
  reg [  COUNT_W-1:0] status_sent_reg;
  reg [BACKLOG_W-1:0] status_backlog_reg;
  reg                 status_init_reg;

  always @(posedge clk) begin
    if (!rst_n) status_valid_reg <= 1'b0;
    else status_valid_reg <= status_in_valid;
    status_src_reg     <= status_in_src;
    status_number_reg  <= status_in_number;
    status_sent_reg    <= status_in_sent;
    status_backlog_reg <= status_in_backlog;
    status_init_reg    <= status_in_init;
  end

  wire [COUNT_W-1:0] status_granted = granted_reg[status_src_reg*COUNT_W+:COUNT_W];
  wire [OCC_W-1:0] status_room = room_reg[status_src_reg*OCC_W+:OCC_W];
  wire [COUNT_W-1:0] status_last = last_number_reg[status_src_reg*COUNT_W+:COUNT_W];
  wire status_up = up_reg[status_src_reg];
  wire status_enabled = peer_enable_reg[status_src_reg] && active_reg;
  wire [COUNT_W-1:0] number_step = status_number_reg - status_last;
  wire number_newer = (number_step != {COUNT_W{1'b0}}) && (number_step <= HALF_RANGE);

  wire init_taken = status_valid_reg && status_init_reg && status_enabled;
  wire update_taken = status_valid_reg && !status_init_reg && status_up && number_newer;
  wire status_dropped = status_valid_reg && !status_init_reg && !status_up;

  // FREED is GRANTED less the cells outstanding, WINDOW - room
  wire [  COUNT_W-1:0] status_outstanding_init = WINDOW_COUNT - {{(COUNT_W - OCC_W) {1'b0}}, status_room};
  wire [COUNT_W-1:0] status_freed = status_granted - status_outstanding_init;
  wire [  COUNT_W-1:0] status_outstanding = status_init_reg ? status_outstanding_init :
      (status_granted - status_sent_reg);

  // ===========================================================================
  // Grant stage
  // ===========================================================================
  reg stage_valid_reg;
  reg [NODE_W-1:0] stage_src_reg;
  reg [NUM_NODES-1:0] stage_hot_reg;
  reg [TOKEN_W-1:0] tokens_reg;

  wire [DEPTH_W-1:0] token_cells = tokens_reg[TOKEN_W-1:FRAC_W];
  reg [QUANTUM_W-1:0] stage_size;
  integer stage_index;

  // The grant stage reads its source through the one-hot copy
  always @* begin
    stage_size = {QUANTUM_W{1'b0}};
    for (stage_index = 0; stage_index < NUM_NODES; stage_index = stage_index + 1) begin
      if (stage_hot_reg[stage_index]) begin
        stage_size = stage_size | size_reg[stage_index*QUANTUM_W+:QUANTUM_W];
      end
    end
  end

  wire tokens_short = token_cells < {{(DEPTH_W - QUANTUM_W) {1'b0}}, stage_size};
  wire [QUANTUM_W-1:0] grant_cells = !stage_valid_reg ? {QUANTUM_W{1'b0}} :
      tokens_short ? token_cells[QUANTUM_W-1:0] : stage_size;
  wire grant_valid = grant_cells != {QUANTUM_W{1'b0}};

  // A STATUS of the source in the grant stage sets the demand left after it
  wire [QUANTUM_W-1:0] status_grant = (grant_valid && (stage_src_reg == status_src_reg)) ?
      grant_cells : {QUANTUM_W{1'b0}};
  wire [ DEMAND_W-1:0] status_demand = {2'b00, status_backlog_reg} - {2'b00, status_outstanding} -
      {{(DEMAND_W - QUANTUM_W) {1'b0}}, status_grant};

  // Grant size from the demand alone, before the room is taken into account
  function [QUANTUM_W-1:0] size_of_demand;
    input [DEMAND_W-1:0] demand;
    input [QUANTUM_W-1:0] quantum;
    begin
      if (demand[DEMAND_W-1] || (demand == {DEMAND_W{1'b0}})) size_of_demand = {QUANTUM_W{1'b0}};
      else if (demand < {{(DEMAND_W - QUANTUM_W) {1'b0}}, quantum})
        size_of_demand = demand[QUANTUM_W-1:0];
      else size_of_demand = quantum;
    end
  endfunction

  wire [QUANTUM_W-1:0] status_size = size_of_demand(status_demand, quantum_used);

  // ---------------------------------------------------------------------------
  // Rate bucket
  // ---------------------------------------------------------------------------
  wire [  TOKEN_W:0] tokens_sum = {1'b0, tokens_reg} -
      {{(TOKEN_W + 1 - QUANTUM_W - FRAC_W) {1'b0}}, grant_cells, {FRAC_W{1'b0}}} +
      {{(TOKEN_W + 1 - RATE_W) {1'b0}}, rate_used};
  wire [TOKEN_W:0] tokens_limit = {1'b0, cfg_bucket_depth, {FRAC_W{1'b0}}};

  always @(posedge clk) begin
    if (!rst_n) tokens_reg <= {TOKEN_W{1'b0}};
    else if (tokens_sum > tokens_limit) tokens_reg <= tokens_limit[TOKEN_W-1:0];
    else tokens_reg <= tokens_sum[TOKEN_W-1:0];
  end

  // ===========================================================================
  // Pick stage
  // ===========================================================================
  // The source in the grant stage is left out, so that it is never picked on
  // the demand and room that its grant is about to lower.
  reg [NUM_NODES-1:0] stage_mask;
  reg [NODE_W-1:0] pick_pointer_reg;
  wire [ NUM_NODES-1:0] candidates = eligible_reg & positive & ~stage_mask &
      {NUM_NODES{token_cells != {DEPTH_W{1'b0}}}};
  wire pick_valid;
  wire [NODE_W-1:0] pick_src;

  // Deficits are refilled only in a cycle without a grant stage
  wire                  refill = !stage_valid_reg && (eligible_reg != {NUM_NODES{1'b0}}) &&
      ((eligible_reg & positive) == {NUM_NODES{1'b0}});

  always @* begin
    stage_mask = stage_hot_reg & {NUM_NODES{stage_valid_reg}};
  end

  ick_fab_credit_sched_pick #(
      .NUM_NODES(NUM_NODES),
      .NUM_LINKS(NUM_LINKS),
      .WINDOW   (WINDOW),
      .DATA_W   (DATA_W)
  ) u_grant_pick (
      .request(candidates),
      .pointer(pick_pointer_reg),
      .found  (pick_valid),
      .index  (pick_src)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg  <= 1'b0;
      stage_src_reg    <= {NODE_W{1'b0}};
      stage_hot_reg    <= FIRST_HOT;
      pick_pointer_reg <= {NODE_W{1'b0}};
    end else begin
      stage_valid_reg <= pick_valid;
      stage_src_reg   <= pick_src;
      stage_hot_reg   <= FIRST_HOT << pick_src;
      if (pick_valid) pick_pointer_reg <= pick_src + 1'b1;
    end
  end

  // ===========================================================================
  // CREDIT choice
  // ===========================================================================
  reg credit_valid_reg;
  reg [NODE_W-1:0] credit_dest_reg;
  reg [COUNT_W-1:0] credit_limit_reg;
  reg [COUNT_W-1:0] credit_base_reg;
  reg credit_ack_reg;
  reg credit_resync_reg;
  reg [NODE_W-1:0] message_pointer_reg;

  // ACKs first, then RESYNCs whose hold has run out, then count CREDITs
  wire [NUM_NODES-1:0] resync_ready = resync_reg & ~resync_held;
  wire ack_any = ack_reg != {NUM_NODES{1'b0}};
  wire resync_any = resync_ready != {NUM_NODES{1'b0}};
  wire [NUM_NODES-1:0] message_request = ack_any ? ack_reg : resync_any ? resync_ready : mark_reg;
  wire message_found;
  wire [NODE_W-1:0] message_src;
  wire message_load = active_reg && message_found && (!credit_valid_reg || credit_msg_ready);
  wire message_resync = !ack_any && resync_any;

  // FREED of every source is formed beside the pick, so that only a mux
  // follows it
  reg [NUM_NODES*COUNT_W-1:0] freed;
  wire [COUNT_W-1:0] message_granted = granted_reg[message_src*COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] message_freed = freed[message_src*COUNT_W+:COUNT_W];

  ick_fab_credit_sched_pick #(
      .NUM_NODES(NUM_NODES),
      .NUM_LINKS(NUM_LINKS),
      .WINDOW   (WINDOW),
      .DATA_W   (DATA_W)
  ) u_message_pick (
      .request(message_request),
      .pointer(message_pointer_reg),
      .found  (message_found),
      .index  (message_src)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_valid_reg    <= 1'b0;
      message_pointer_reg <= {NODE_W{1'b0}};
    end else begin
      // Emptied while the node is not active. A CREDIT chosen in the first such
      // cycle, by the registered copy, is dropped with its request cleared.
      if (!node_active) begin
        credit_valid_reg <= 1'b0;
      end else if (message_load) begin
        credit_valid_reg    <= 1'b1;
        message_pointer_reg <= message_src + 1'b1;
      end else if (credit_msg_ready) begin
        credit_valid_reg <= 1'b0;
      end
    end
    if (message_load) begin
      credit_dest_reg   <= message_src;
      credit_limit_reg  <= message_granted;
      credit_base_reg   <= ack_any ? message_freed : {COUNT_W{1'b0}};
      credit_ack_reg    <= ack_any;
      credit_resync_reg <= message_resync;
    end
  end

  assign credit_msg_valid  = credit_valid_reg;
  assign credit_msg_dest   = credit_dest_reg;
  assign credit_msg_limit  = credit_limit_reg;
  assign credit_msg_base   = credit_base_reg;
  assign credit_msg_ack    = credit_ack_reg;
  assign credit_msg_resync = credit_resync_reg;

  // ===========================================================================
  // Restart
  // ===========================================================================
  // The ACK of an INIT waits for the flush to take effect. FREED and
  // REP_SENT are then set to the head that the reorder unit reports, so the
  // room and the demand of the source move by the same difference. The
  // report is registered, and the difference is formed in the next cycle and
  // applied in the one after, to keep the 32-way mux and the subtraction off
  // the path to the eligibility bits.
  reg flushed_valid_reg;
  reg [NODE_W-1:0] flushed_src_reg;
  reg [COUNT_W-1:0] flushed_expected_reg;
  reg restart_apply_reg;
  reg [NODE_W-1:0] restart_src_reg;
  reg [COUNT_W-1:0] restart_delta_reg;
  reg [1:0] flushed_frees;

  wire [COUNT_W-1:0] flushed_freed = freed[flushed_src_reg*COUNT_W+:COUNT_W];
  // A report taken with or before an INIT of its source ends no restart. An
  // INIT in the cycle the difference is applied keeps the restart itself.
  wire                 restart_found = flushed_valid_reg && restart_reg[flushed_src_reg] &&
      !(init_taken && (status_src_reg == flushed_src_reg));
  wire restart_done = restart_apply_reg && restart_reg[restart_src_reg];

  always @* begin
    flushed_frees = 2'd0;
    for (lane = 0; lane < L; lane = lane + 1) begin
      if (free_valid_reg[lane] && (free_src_reg[lane*NODE_W+:NODE_W] == flushed_src_reg))
        flushed_frees = flushed_frees + 1'b1;
    end
    if (skip_valid_reg && (skip_src_reg == flushed_src_reg)) flushed_frees = flushed_frees + 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      flushed_valid_reg <= 1'b0;
      restart_apply_reg <= 1'b0;
    end else begin
      flushed_valid_reg <= flushed_valid;
      restart_apply_reg <= restart_found;
    end
    flushed_src_reg <= flushed_src;
    flushed_expected_reg <= flushed_expected;
    restart_src_reg <= flushed_src_reg;
    restart_delta_reg    <= flushed_expected_reg - flushed_freed -
        {{(COUNT_W - 2) {1'b0}}, flushed_frees};
  end

  // ===========================================================================
  // Next state of every source
  // ===========================================================================
  reg [          1:0] frees;
  reg [QUANTUM_W-1:0] granted_here;
  reg [   SIZE_W-1:0] room_wide;
  reg                 grant_here;
  reg                 status_here;
  reg                 init_here;
  reg                 going_down;
  reg                 request_here;
  reg                 sent_here;
  reg                 cleared_here;
  reg                 flush_here;
  reg                 restart_here;
  reg [ DEMAND_W-1:0] demand_kept;
  reg [ DEMAND_W-1:0] demand_restart;
  reg [    OCC_W-1:0] room_restart;
  reg [QUANTUM_W-1:0] size_kept;
  reg [QUANTUM_W-1:0] size_status;
  reg [DEFICIT_W-1:0] deficit_now;
  reg [DEFICIT_W-1:0] refill_now;
  reg [    AGE_W-1:0] age_now;
  reg [    OCC_W-1:0] room_now;
  reg [QUANTUM_W-1:0] size_now;
  reg [   NODE_W-1:0] flush_choice;
  reg                 flush_any;

  // Lowest source with a flush wanted
  always @* begin
    flush_any = flush_reg != {NUM_NODES{1'b0}};
    flush_choice = {NODE_W{1'b0}};
    for (source = NUM_NODES - 1; source >= 0; source = source - 1) begin
      if (flush_reg[source]) flush_choice = source[NODE_W-1:0];
    end
  end

  always @* begin
    for (source = 0; source < NUM_NODES; source = source + 1) begin
      positive[source] = !deficit_reg[source*DEFICIT_W+DEFICIT_W-1] &&
          (deficit_reg[source*DEFICIT_W+:DEFICIT_W] != {DEFICIT_W{1'b0}});
      resync_held[source] = resync_age_reg[source*AGE_W+:AGE_W] != {AGE_W{1'b0}};
      freed[source*COUNT_W+:COUNT_W] = granted_reg[source*COUNT_W+:COUNT_W] - WINDOW_COUNT +
          {{(COUNT_W - OCC_W) {1'b0}}, room_reg[source*OCC_W+:OCC_W]};
    end
  end

  always @* begin
    for (source = 0; source < NUM_NODES; source = source + 1) begin
      // Events of this source
      frees = 2'd0;
      for (lane = 0; lane < L; lane = lane + 1) begin
        if (free_valid_reg[lane] && (free_src_reg[lane*NODE_W+:NODE_W] == source[NODE_W-1:0]))
          frees = frees + 1'b1;
      end
      if (skip_valid_reg && (skip_src_reg == source[NODE_W-1:0])) frees = frees + 1'b1;
      request_here = status_dropped && (status_src_reg == source[NODE_W-1:0]);
      for (lane = 0; lane < L; lane = lane + 1) begin
        if (drop_valid[lane] && (drop_src[lane*NODE_W+:NODE_W] == source[NODE_W-1:0]) &&
            (drop_cause[lane*DROP_W+:DROP_W] == `ICK_FAB_DROP_FLOW_DOWN))
          request_here = 1'b1;
      end
      grant_here = grant_valid && stage_hot_reg[source];
      granted_here = grant_here ? grant_cells : {QUANTUM_W{1'b0}};
      status_here = (init_taken || update_taken) && (status_src_reg == source[NODE_W-1:0]);
      init_here = init_taken && (status_src_reg == source[NODE_W-1:0]);
      going_down = up_reg[source] && (!peer_enable_reg[source] || !active_reg);
      sent_here = message_load && (message_src == source[NODE_W-1:0]);
      cleared_here = sent_here && !message_resync;
      flush_here = !init_taken && (flush_choice == source[NODE_W-1:0]);
      restart_here = restart_done && (restart_src_reg == source[NODE_W-1:0]);

      // Flow state
      up_next[source] = init_here || (up_reg[source] && !going_down);
      last_number_next[source*COUNT_W+:COUNT_W] = status_here ? status_number_reg :
          last_number_reg[source*COUNT_W+:COUNT_W];
      flush_next[source] = going_down || (flush_reg[source] && !flush_here && !init_here);
      restart_next[source] = up_next[source] && (init_here || (restart_reg[source] && !restart_here));

      // Counts
      granted_next[source*COUNT_W+:COUNT_W] = granted_reg[source*COUNT_W+:COUNT_W] +
          {{(COUNT_W - QUANTUM_W) {1'b0}}, granted_here};
      room_wide = {{(SIZE_W - OCC_W) {1'b0}}, room_reg[source*OCC_W+:OCC_W]} -
          {{(SIZE_W - QUANTUM_W) {1'b0}}, granted_here} + {{(SIZE_W - 2) {1'b0}}, frees};
      room_now = room_wide[OCC_W-1:0];
      demand_kept = demand_reg[source*DEMAND_W+:DEMAND_W] -
          {{(DEMAND_W - QUANTUM_W) {1'b0}}, granted_here};

      // REP_SENT follows FREED until the restart is done. A source is not
      // granted during its restart, so these sums reach only the registers.
      demand_restart = demand_kept;
      room_restart = room_now;
      if (restart_reg[source]) demand_restart = demand_restart + {{(DEMAND_W - 2) {1'b0}}, frees};
      if (restart_here) begin
        room_restart = room_restart + restart_delta_reg[OCC_W-1:0];
        demand_restart = demand_restart +
            {{(DEMAND_W - COUNT_W) {restart_delta_reg[COUNT_W-1]}}, restart_delta_reg};
      end
      room_next[source*OCC_W+:OCC_W] = room_restart;
      demand_next[source*DEMAND_W+:DEMAND_W] = status_here ? status_demand : demand_restart;

      // Deficit: a grant, a refill or a flow going down
      deficit_now = deficit_reg[source*DEFICIT_W+:DEFICIT_W];
      refill_now = {1'b0, refill_reg[source*REFILL_W+:REFILL_W]};
      if (going_down) deficit_now = {DEFICIT_W{1'b0}};
      else if (grant_here)
        deficit_now = deficit_now - {{(DEFICIT_W - QUANTUM_W) {1'b0}}, grant_cells};
      else if (refill && up_reg[source] && !demand_reg[source*DEMAND_W+DEMAND_W-1] &&
               (demand_reg[source*DEMAND_W+:DEMAND_W] != {DEMAND_W{1'b0}}))
        deficit_now = positive[source] ? refill_now : deficit_now + refill_now;
      deficit_next[source*DEFICIT_W+:DEFICIT_W] = deficit_now;

      // Grant size and eligibility for the next pick. Both sizes are formed
      // before the STATUS decision, which then only selects. The room and a
      // size are compared at the wider of their widths because either can be
      // the wider one across the legal windows.
      size_kept = size_of_demand(demand_kept, quantum_used);
      if ({{(SIZE_W - QUANTUM_W) {1'b0}}, size_kept} > room_wide)
        size_kept = room_wide[QUANTUM_W-1:0];
      size_status = status_size;
      if ({{(SIZE_W - QUANTUM_W) {1'b0}}, size_status} > room_wide)
        size_status = room_wide[QUANTUM_W-1:0];
      size_now = status_here ? size_status : size_kept;
      if (!up_next[source] || restart_next[source] || restart_here) size_now = {QUANTUM_W{1'b0}};
      size_next[source*QUANTUM_W+:QUANTUM_W] = size_now;
      eligible_next[source] = (size_now != {QUANTUM_W{1'b0}}) &&
          (cfg_weight[source*WEIGHT_W+:WEIGHT_W] != {WEIGHT_W{1'b0}});

      // CREDIT wanted
      mark_next[source] = up_next[source] &&
          (grant_here || refresh_tick || (mark_reg[source] && !cleared_here));
      ack_next[source] = up_next[source] && !init_here &&
          (restart_here || (ack_reg[source] && !sent_here));
      resync_next[source] = !up_next[source] && active_reg &&
          (request_here || (resync_reg[source] && !(sent_here && message_resync)));

      // A RESYNC holds off the next for the rest of its refresh interval
      // and the whole of the following one
      age_now = resync_age_reg[source*AGE_W+:AGE_W];
      if (sent_here && message_resync) age_now = RESYNC_HOLD;
      else if (refresh_tick && (age_now != {AGE_W{1'b0}})) age_now = age_now - 1'b1;
      resync_age_next[source*AGE_W+:AGE_W] = age_now;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      up_reg          <= {NUM_NODES{1'b0}};
      granted_reg     <= {NUM_NODES * COUNT_W{1'b0}};
      room_reg        <= {NUM_NODES{WINDOW_ROOM}};
      demand_reg      <= {NUM_NODES * DEMAND_W{1'b0}};
      last_number_reg <= {NUM_NODES * COUNT_W{1'b0}};
      deficit_reg     <= {NUM_NODES * DEFICIT_W{1'b0}};
      size_reg        <= {NUM_NODES * QUANTUM_W{1'b0}};
      eligible_reg    <= {NUM_NODES{1'b0}};
      mark_reg        <= {NUM_NODES{1'b0}};
      ack_reg         <= {NUM_NODES{1'b0}};
      resync_reg      <= {NUM_NODES{1'b0}};
      resync_age_reg  <= {NUM_NODES * AGE_W{1'b0}};
      flush_reg       <= {NUM_NODES{1'b0}};
      restart_reg     <= {NUM_NODES{1'b0}};
    end else begin
      up_reg          <= up_next;
      granted_reg     <= granted_next;
      room_reg        <= room_next;
      demand_reg      <= demand_next;
      last_number_reg <= last_number_next;
      deficit_reg     <= deficit_next;
      size_reg        <= size_next;
      eligible_reg    <= eligible_next;
      mark_reg        <= mark_next;
      ack_reg         <= ack_next;
      resync_reg      <= resync_next;
      resync_age_reg  <= resync_age_next;
      flush_reg       <= flush_next;
      restart_reg     <= restart_next;
    end
  end

  // ===========================================================================
  // Flush, sent and flow-down outputs
  // ===========================================================================
  reg               flush_valid_reg;
  reg [ NODE_W-1:0] flush_src_reg;
  reg               sent_valid_reg;
  reg [ NODE_W-1:0] sent_src_reg;
  reg [COUNT_W-1:0] sent_count_reg;
  reg               status_down_valid_reg;
  reg [ NODE_W-1:0] status_down_src_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_valid_reg       <= 1'b0;
      sent_valid_reg        <= 1'b0;
      status_down_valid_reg <= 1'b0;
    end else begin
      flush_valid_reg       <= init_taken || flush_any;
      sent_valid_reg        <= init_taken || update_taken;
      status_down_valid_reg <= status_dropped;
    end
    flush_src_reg       <= init_taken ? status_src_reg : flush_choice;
    sent_src_reg        <= status_src_reg;
    sent_count_reg      <= init_taken ? status_freed : status_sent_reg;
    status_down_src_reg <= status_src_reg;
  end

  assign flush_valid       = flush_valid_reg;
  assign flush_src         = flush_src_reg;
  assign sent_valid        = sent_valid_reg;
  assign sent_src          = sent_src_reg;
  assign sent_count        = sent_count_reg;
  assign status_down_valid = status_down_valid_reg;
  assign status_down_src   = status_down_src_reg;

endmodule
