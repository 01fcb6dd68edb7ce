// =============================================================================
// ick_fab_tx_flow_status.v : backlog and STATUS messages per destination
// =============================================================================
`include "ick_fab_defs.vh"

module ick_fab_tx_flow_status #(
    `include "ick_fab_params.vh"
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     node_active,
    input  wire [                       TIME_W-1:0] cfg_refresh_period,
    input  wire [                      COUNT_W-1:0] cfg_status_step,
    input  wire [                       TIME_W-1:0] now,
    input  wire [NUM_NODES*`ICK_FAB_TX_STATE_W-1:0] flow_state,
    input  wire [            NUM_NODES*COUNT_W-1:0] flow_sent,
    input  wire [                    NUM_NODES-1:0] init_start,
    input  wire [               `ICK_FAB_LANES-1:0] sent_valid,
    input  wire [        `ICK_FAB_LANES*NODE_W-1:0] sent_dest,
    input  wire [       `ICK_FAB_LANES*COUNT_W-1:0] sent_value,
    input  wire                                     s_backlog_valid,
    input  wire [                       NODE_W-1:0] s_backlog_dest,
    input  wire [                    BACKLOG_W-1:0] s_backlog_cells,
    output wire                                     status_msg_valid,
    input  wire                                     status_msg_ready,
    output wire [                       NODE_W-1:0] status_msg_dest,
    output wire [                      COUNT_W-1:0] status_msg_number,
    output wire [                      COUNT_W-1:0] status_msg_sent,
    output wire [                    BACKLOG_W-1:0] status_msg_backlog,
    output wire                                     status_msg_init
);

  localparam LANES = `ICK_FAB_LANES;
  localparam STATE_W = `ICK_FAB_TX_STATE_W;
  localparam [NUM_NODES-1:0] FIRST_HOT = 1;

  integer                           lane;
  integer                           flow_index;

  // ===========================================================================
  // Flow registers, gathered from the flows below
  // ===========================================================================
  wire    [NUM_NODES*BACKLOG_W-1:0] backlog_all;
  wire    [NUM_NODES*BACKLOG_W-1:0] last_backlog_all;
  wire    [  NUM_NODES*COUNT_W-1:0] last_sent_all;
  wire    [  NUM_NODES*COUNT_W-1:0] number_all;

  // ===========================================================================
  // Backlog report
  // ===========================================================================
  // The report is registered first, then compared with the flow's backlog
  // and with the backlog of its last STATUS.
  reg                               report_valid_reg;
  reg     [             NODE_W-1:0] report_dest_reg;
  reg     [          BACKLOG_W-1:0] report_cells_reg;
  reg     [          NUM_NODES-1:0] report_hot_reg;

  always @(posedge clk) begin
    if (!rst_n) report_valid_reg <= 1'b0;
    else report_valid_reg <= s_backlog_valid;
  end

  always @(posedge clk) begin
    report_dest_reg  <= s_backlog_dest;
    report_cells_reg <= s_backlog_cells;
    report_hot_reg   <= FIRST_HOT << s_backlog_dest;
  end

  // The flow's backlogs are read through the one-hot copy of the destination
  reg [BACKLOG_W-1:0] report_old;
  reg [BACKLOG_W-1:0] report_last;

  always @* begin
    report_old  = {BACKLOG_W{1'b0}};
    report_last = {BACKLOG_W{1'b0}};
    for (flow_index = 0; flow_index < NUM_NODES; flow_index = flow_index + 1) begin
      if (report_hot_reg[flow_index]) begin
        report_old  = report_old | backlog_all[flow_index*BACKLOG_W+:BACKLOG_W];
        report_last = report_last | last_backlog_all[flow_index*BACKLOG_W+:BACKLOG_W];
      end
    end
  end

  // Both differences are formed at once, and the borrow picks one
  wire [BACKLOG_W:0] report_rise = {1'b0, report_cells_reg} - {1'b0, report_last};
  wire [BACKLOG_W-1:0] report_fall = report_last - report_cells_reg;
  wire [BACKLOG_W-1:0] report_moved =
      report_rise[BACKLOG_W] ? report_fall : report_rise[BACKLOG_W-1:0];
  wire                 report_crossed = (report_old == {BACKLOG_W{1'b0}}) !=
      (report_cells_reg == {BACKLOG_W{1'b0}});
  wire                 report_event = report_valid_reg && (report_crossed ||
      ((report_moved != {BACKLOG_W{1'b0}}) && (report_moved >= cfg_status_step)));

  // A pick in this cycle records the flow's present backlog, so the report
  // is also measured against that backlog. Its step compare is left to the
  // next cycle, because a second compare here misses the clock.
  wire [BACKLOG_W:0] report_rise_picked = {1'b0, report_cells_reg} - {1'b0, report_old};
  wire [BACKLOG_W-1:0] report_fall_picked = report_old - report_cells_reg;
  wire [BACKLOG_W-1:0] report_moved_picked =
      report_rise_picked[BACKLOG_W] ? report_fall_picked : report_rise_picked[BACKLOG_W-1:0];

  // ===========================================================================
  // Sent counts
  // ===========================================================================
  // A lane that sent a cell brings its flow's new sent count one cycle later
  reg [COUNT_W-1:0] sent_moved[0:LANES-1];
  reg [LANES-1:0] sent_event;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      sent_moved[lane] = sent_value[lane*COUNT_W+:COUNT_W] -
          last_sent_all[sent_dest[lane*NODE_W+:NODE_W]*COUNT_W+:COUNT_W];
      sent_event[lane] = sent_valid[lane] && (sent_moved[lane] != {COUNT_W{1'b0}}) &&
          (sent_moved[lane] >= cfg_status_step);
    end
  end

  // ===========================================================================
  // Registered events
  // ===========================================================================
  // The compares above end in a register, and the request is raised one cycle
  // later, because the mux, subtract and compare fill the cycle.
  reg                     event_report_reg;
  reg                     event_report_valid_reg;
  reg                     event_report_crossed_reg;
  reg  [   BACKLOG_W-1:0] event_report_moved_reg;
  reg  [      NODE_W-1:0] event_report_dest_reg;
  reg  [       LANES-1:0] event_sent_reg;
  reg  [LANES*NODE_W-1:0] event_sent_dest_reg;
  wire                    event_report_picked;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_report_reg         <= 1'b0;
      event_report_valid_reg   <= 1'b0;
      event_report_crossed_reg <= 1'b0;
      event_sent_reg           <= {LANES{1'b0}};
    end else begin
      event_report_reg         <= report_event;
      event_report_valid_reg   <= report_valid_reg;
      event_report_crossed_reg <= report_valid_reg && report_crossed;
      event_sent_reg           <= sent_event;
    end
  end

  always @(posedge clk) begin
    event_report_moved_reg <= report_moved_picked;
    event_report_dest_reg  <= report_dest_reg;
    event_sent_dest_reg    <= sent_dest;
  end

  // The report measured against the backlog of last cycle's pick
  assign event_report_picked = event_report_crossed_reg || (event_report_valid_reg &&
      (event_report_moved_reg != {BACKLOG_W{1'b0}}) && (event_report_moved_reg >= cfg_status_step));

  // ===========================================================================
  // Round-robin pick among the flows with a STATUS due
  // ===========================================================================
  reg  [   NODE_W-1:0] pointer_reg;
  wire [NUM_NODES-1:0] eligible;
  reg  [NUM_NODES-1:0] upper;
  reg                  upper_found;
  reg                  any_found;
  reg  [   NODE_W-1:0] upper_index;
  reg  [   NODE_W-1:0] any_index;
  reg                  pick_valid;
  reg  [   NODE_W-1:0] pick;
  reg                  output_valid_reg;
  wire                 output_free = !output_valid_reg || status_msg_ready;

  always @* begin
    upper_found = 1'b0;
    any_found   = 1'b0;
    upper_index = {NODE_W{1'b0}};
    any_index   = {NODE_W{1'b0}};
    for (flow_index = NUM_NODES - 1; flow_index >= 0; flow_index = flow_index - 1) begin
      upper[flow_index] = eligible[flow_index] && (flow_index >= pointer_reg);
      if (upper[flow_index]) begin
        upper_found = 1'b1;
        upper_index = flow_index[NODE_W-1:0];
      end
      if (eligible[flow_index]) begin
        any_found = 1'b1;
        any_index = flow_index[NODE_W-1:0];
      end
    end
    pick_valid = node_active && output_free && any_found;
    pick = upper_found ? upper_index : any_index;
  end

  // ===========================================================================
  // Per-flow STATUS state
  // ===========================================================================
  genvar flow;
  generate
    for (flow = 0; flow < NUM_NODES; flow = flow + 1) begin : g_flow
      reg [BACKLOG_W-1:0] backlog_reg;
      reg [BACKLOG_W-1:0] last_backlog_reg;
      reg [COUNT_W-1:0] last_sent_reg;
      reg [COUNT_W-1:0] number_reg;
      reg [TIME_W-1:0] refresh_start_reg;
      reg refresh_due_reg;
      reg status_due_reg;
      reg init_due_reg;
      reg picked_reg;
      wire [TIME_W-1:0] elapsed = now - refresh_start_reg;
      wire [STATE_W-1:0] state = flow_state[flow*STATE_W+:STATE_W];
      wire down = (state == `ICK_FAB_TX_DOWN);
      wire in_init = (state == `ICK_FAB_TX_INIT);
      wire picked = pick_valid && (pick == flow);

      wire reported = report_valid_reg && (report_dest_reg == flow);

      // The events were compared last cycle against the counts recorded
      // before that cycle's pick. Such a pick already carried the sent
      // counts, and a report is then judged against the backlog it carried.
      wire report_moved_flow = picked_reg ? event_report_picked : event_report_reg;
      wire moved = (report_moved_flow && (event_report_dest_reg == flow)) ||
          (!picked_reg && event_sent_reg[0] && (event_sent_dest_reg[0+:NODE_W] == flow)) ||
          (!picked_reg && event_sent_reg[1] && (event_sent_dest_reg[NODE_W+:NODE_W] == flow));

      always @(posedge clk) begin
        if (!rst_n) begin
          backlog_reg       <= {BACKLOG_W{1'b0}};
          last_backlog_reg  <= {BACKLOG_W{1'b0}};
          last_sent_reg     <= {COUNT_W{1'b0}};
          number_reg        <= {COUNT_W{1'b0}};
          refresh_start_reg <= {TIME_W{1'b0}};
          refresh_due_reg   <= 1'b0;
          status_due_reg    <= 1'b0;
          init_due_reg      <= 1'b0;
          picked_reg        <= 1'b0;
        end else begin
          if (reported) backlog_reg <= report_cells_reg;
          picked_reg <= picked;

          if (picked) begin
            last_backlog_reg  <= backlog_reg;
            last_sent_reg     <= flow_sent[flow*COUNT_W+:COUNT_W];
            number_reg        <= number_reg + 1'b1;
            refresh_start_reg <= now;
            refresh_due_reg   <= 1'b0;
          end else if (elapsed >= cfg_refresh_period) begin
            refresh_due_reg <= 1'b1;
          end

          // An event raised now was found in the last cycle, and a pick of
          // this cycle carries both the sent count and the backlog it saw
          if (down) status_due_reg <= 1'b0;
          else if (moved && !picked) status_due_reg <= 1'b1;
          else if (picked) status_due_reg <= 1'b0;

          if (!in_init || picked) init_due_reg <= 1'b0;
          else if (init_start[flow]) init_due_reg <= 1'b1;
        end
      end

      assign eligible[flow] = in_init ? (init_due_reg || init_start[flow] || refresh_due_reg) :
          !down && (status_due_reg || refresh_due_reg);

      assign backlog_all[flow*BACKLOG_W+:BACKLOG_W] = backlog_reg;
      assign last_backlog_all[flow*BACKLOG_W+:BACKLOG_W] = last_backlog_reg;
      assign last_sent_all[flow*COUNT_W+:COUNT_W] = last_sent_reg;
      assign number_all[flow*COUNT_W+:COUNT_W] = number_reg;
    end
  endgenerate

  // ===========================================================================
  // STATUS output register
  // ===========================================================================
  // A STATUS not yet taken when the node stops being active is withdrawn
  reg [   NODE_W-1:0] output_dest_reg;
  reg [  COUNT_W-1:0] output_number_reg;
  reg [  COUNT_W-1:0] output_sent_reg;
  reg [BACKLOG_W-1:0] output_backlog_reg;
  reg                 output_init_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      output_valid_reg <= 1'b0;
      pointer_reg      <= {NODE_W{1'b0}};
    end else begin
      if (!node_active) output_valid_reg <= 1'b0;
      else if (output_free) output_valid_reg <= pick_valid;
      if (pick_valid) pointer_reg <= pick + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (pick_valid) begin
      output_dest_reg    <= pick;
      output_number_reg  <= number_all[pick*COUNT_W+:COUNT_W] + 1'b1;
      output_sent_reg    <= flow_sent[pick*COUNT_W+:COUNT_W];
      output_backlog_reg <= backlog_all[pick*BACKLOG_W+:BACKLOG_W];
      output_init_reg    <= (flow_state[pick*STATE_W+:STATE_W] == `ICK_FAB_TX_INIT);
    end
  end

  assign status_msg_valid   = output_valid_reg;
  assign status_msg_dest    = output_dest_reg;
  assign status_msg_number  = output_number_reg;
  assign status_msg_sent    = output_sent_reg;
  assign status_msg_backlog = output_backlog_reg;
  assign status_msg_init    = output_init_reg;

endmodule
