// =============================================================================
// tb_tx_flow.sv : unit testbench for the transmit flows
// =============================================================================
`include "ick_fab_defs.vh"

module tb_tx_flow #(
    parameter int NUM_NODES = 32,
    parameter int DATA_W    = 32
) ();

  // ===========================================================================
  // Sizes and encodings
  // ===========================================================================
  localparam int NUM_LINKS = 4;
  localparam int WINDOW = 256;
  localparam int LANES = 2;
  localparam int NODE_W = $clog2(NUM_NODES);
  localparam int COUNT_W = 16;
  localparam int BACKLOG_W = 16;
  localparam int TIME_W = 16;
  localparam int ROOM_W = 4;
  localparam int STATE_W = 2;
  localparam int EVENT_W = 2;
  localparam int QUEUE_DEPTH = 8;

  localparam int DOWN = 0;
  localparam int INIT = 1;
  localparam int WAIT = 2;
  localparam int UP = 3;
  localparam int SENT = 0;
  localparam int NO_CREDIT = 1;
  localparam int FLOW_DOWN = 2;

  // Cycles a flow may owe pulses without giving one, and from a CREDIT on
  // credit_in to the first pulse it raises
  localparam int PULSE_GAP = 3;
  localparam int PULSE_LATENCY = 3;

  // Cycles from a STATUS trigger to the STATUS handshake, beyond the stalled
  // cycles of the STATUS output: one per flow of the round robin and a margin
  // for the unit's own latency, which the specification leaves open
  localparam int STATUS_MARGIN = 4;
  localparam int STATUS_DUE_BOUND = NUM_NODES + STATUS_MARGIN;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic [           NODE_W-1:0] cfg_node_id = '0;
  logic                         node_active = 1'b0;
  logic [        NUM_NODES-1:0] cfg_peer_enable = '1;
  logic [           TIME_W-1:0] cfg_quiet_time = 16'd30;
  logic [           TIME_W-1:0] cfg_refresh_period = 16'd200;
  logic [          COUNT_W-1:0] cfg_status_step = 16'd8;
  logic [            LANES-1:0] s_tx_valid = '0;
  wire  [            LANES-1:0] s_tx_ready;
  logic [     LANES*NODE_W-1:0] s_tx_dest = '0;
  logic [            LANES-1:0] s_tx_eop = '0;
  logic [     LANES*DATA_W-1:0] s_tx_data = '0;
  wire  [        NUM_NODES-1:0] m_credit;
  wire  [        NUM_NODES-1:0] m_dest_up;
  logic                         s_backlog_valid = 1'b0;
  logic [           NODE_W-1:0] s_backlog_dest = '0;
  logic [        BACKLOG_W-1:0] s_backlog_cells = '0;
  logic [            LANES-1:0] credit_in_valid = '0;
  logic [     LANES*NODE_W-1:0] credit_in_src = '0;
  logic [    LANES*COUNT_W-1:0] credit_in_limit = '0;
  logic [    LANES*COUNT_W-1:0] credit_in_base = '0;
  logic [            LANES-1:0] credit_in_ack = '0;
  logic [            LANES-1:0] credit_in_resync = '0;
  wire  [            LANES-1:0] cell_valid;
  wire  [     LANES*NODE_W-1:0] cell_dest;
  wire  [    LANES*COUNT_W-1:0] cell_seq;
  wire  [            LANES-1:0] cell_eop;
  wire  [     LANES*DATA_W-1:0] cell_data;
  logic [           ROOM_W-1:0] cell_room = ROOM_W'(QUEUE_DEPTH);
  wire                          status_msg_valid;
  logic                         status_msg_ready = 1'b0;
  wire  [           NODE_W-1:0] status_msg_dest;
  wire  [          COUNT_W-1:0] status_msg_number;
  wire  [          COUNT_W-1:0] status_msg_sent;
  wire  [        BACKLOG_W-1:0] status_msg_backlog;
  wire                          status_msg_init;
  wire  [            LANES-1:0] tx_event_valid;
  wire  [     LANES*NODE_W-1:0] tx_event_dest;
  wire  [    LANES*EVENT_W-1:0] tx_event_kind;
  wire  [NUM_NODES*STATE_W-1:0] tx_flow_state;

  always #5 clk = ~clk;

  ick_fab_tx_flow #(
      .NUM_NODES(NUM_NODES),
      .NUM_LINKS(NUM_LINKS),
      .WINDOW   (WINDOW),
      .DATA_W   (DATA_W)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_node_id       (cfg_node_id),
      .node_active       (node_active),
      .cfg_peer_enable   (cfg_peer_enable),
      .cfg_quiet_time    (cfg_quiet_time),
      .cfg_refresh_period(cfg_refresh_period),
      .cfg_status_step   (cfg_status_step),
      .s_tx_valid        (s_tx_valid),
      .s_tx_ready        (s_tx_ready),
      .s_tx_dest         (s_tx_dest),
      .s_tx_eop          (s_tx_eop),
      .s_tx_data         (s_tx_data),
      .m_credit          (m_credit),
      .m_dest_up         (m_dest_up),
      .s_backlog_valid   (s_backlog_valid),
      .s_backlog_dest    (s_backlog_dest),
      .s_backlog_cells   (s_backlog_cells),
      .credit_in_valid   (credit_in_valid),
      .credit_in_src     (credit_in_src),
      .credit_in_limit   (credit_in_limit),
      .credit_in_base    (credit_in_base),
      .credit_in_ack     (credit_in_ack),
      .credit_in_resync  (credit_in_resync),
      .cell_valid        (cell_valid),
      .cell_dest         (cell_dest),
      .cell_seq          (cell_seq),
      .cell_eop          (cell_eop),
      .cell_data         (cell_data),
      .cell_room         (cell_room),
      .status_msg_valid  (status_msg_valid),
      .status_msg_ready  (status_msg_ready),
      .status_msg_dest   (status_msg_dest),
      .status_msg_number (status_msg_number),
      .status_msg_sent   (status_msg_sent),
      .status_msg_backlog(status_msg_backlog),
      .status_msg_init   (status_msg_init),
      .tx_event_valid    (tx_event_valid),
      .tx_event_dest     (tx_event_dest),
      .tx_event_kind     (tx_event_kind),
      .tx_flow_state     (tx_flow_state)
  );

  // ===========================================================================
  // Test knobs
  // ===========================================================================
  string               test_name;
  int                  run_cycles = 6000;
  int                  send_percent = 60;
  int                  overdraw_percent = 2;
  int                  down_send_percent = 2;
  int                  pop_percent = 80;
  bit                  full_rate = 1'b0;
  int                  status_ready_percent = 80;
  int                  backlog_percent = 20;
  int                  backlog_max = 64;
  int                  grant_percent = 30;
  int                  grant_max = 16;
  int                  old_credit_percent = 5;
  int                  resync_per_mille = 0;
  int                  peer_toggle_per_mille = 0;
  int                  inactive_per_mille = 0;
  int                  ack_delay_max = 20;
  int                  double_ack_percent = 0;
  int                  active_dests = NUM_NODES;
  int                  reset_at = -1;
  bit                  reset_active = 1'b0;
  bit                  reset_on_ack = 1'b0;
  int                  peer_back                 [NUM_NODES];
  int                  node_back = -1;
  int                  warmup_cycles = 0;
  int                  errors = 0;

  // ===========================================================================
  // Reference model state
  // ===========================================================================
  int                  cycle = 0;
  int                  status_bound;

  // Flow states as seen last cycle, and the events of last cycle
  int                  state_prev                [NUM_NODES];
  bit                  disabled_prev             [NUM_NODES];
  bit                  ack_prev                  [NUM_NODES];
  bit                  resync_prev               [NUM_NODES];
  int                  load_cycle                [NUM_NODES];
  int                  wait_cycle                [NUM_NODES];

  // Credit and numbering state
  bit    [COUNT_W-1:0] limit_model               [NUM_NODES];
  bit    [COUNT_W-1:0] sent_model                [NUM_NODES];
  bit    [COUNT_W-1:0] sent_start                [NUM_NODES];
  bit    [COUNT_W-1:0] sent_start_prev           [NUM_NODES];
  bit    [COUNT_W-1:0] issued_model              [NUM_NODES];
  int                  pulse_wait                [NUM_NODES];

  typedef struct {
    bit               valid;
    int               src;
    bit [COUNT_W-1:0] limit;
    bit [COUNT_W-1:0] base;
    bit               ack;
    bit               resync;
  } credit_t;
  credit_t                 credit_taken             [    LANES];
  int                      raise_cycle              [NUM_NODES];

  // Upstream: credits held and the cells of last cycle
  int                      upstream_credits         [NUM_NODES];
  bit                      overdrawn                [NUM_NODES];
  bit                      lane_prev_valid          [    LANES];
  int                      lane_prev_dest           [    LANES];
  bit                      lane_prev_credit         [    LANES];
  bit                      lane_drive_credit        [    LANES];
  bit                      lane_prev_eop            [    LANES];
  bit      [   DATA_W-1:0] lane_prev_data           [    LANES];
  int                      outcome_prev             [    LANES];
  int                      outcome_prev_dest        [    LANES];
  bit                      outcome_prev_valid       [    LANES];
  int                      handshakes_prev = 0;
  bit      [    LANES-1:0] ready_expected = '0;

  // Queue of link transmit
  int                      queue_count = 0;

  // STATUS state
  bit      [  COUNT_W-1:0] number_model             [NUM_NODES];
  bit      [  COUNT_W-1:0] status_sent              [NUM_NODES];
  bit      [BACKLOG_W-1:0] status_backlog           [NUM_NODES];
  bit      [BACKLOG_W-1:0] backlog_model            [NUM_NODES];
  bit      [BACKLOG_W-1:0] backlog_start            [NUM_NODES];
  bit      [BACKLOG_W-1:0] backlog_start_prev       [NUM_NODES];
  int                      last_load                [NUM_NODES];
  int                      init_entry               [NUM_NODES];
  int                      reason_cycle             [NUM_NODES];
  int                      reason_latest            [NUM_NODES];
  bit                      reason                   [NUM_NODES];
  bit                      status_valid_prev = 1'b0;
  bit                      status_taken_prev = 1'b0;
  bit                      active_prev = 1'b0;
  longint                  withdrawn_statuses = 0;

  // Sent counts and backlog reports since the last STATUS of each flow, to
  // judge the next STATUS against the counts the last one carried
  int                      moves_sent_cycle         [NUM_NODES] [$];
  int                      moves_sent_value         [NUM_NODES] [$];
  int                      moves_backlog_cycle      [NUM_NODES] [$];
  int                      moves_backlog_value      [NUM_NODES] [$];
  int                      moves_backlog_old        [NUM_NODES] [$];

  // Requests of the STATUS pick: the due flags, the refresh anchor (the cycle
  // whose time stamp the refresh timer holds), the pointer and the pick
  bit                      status_due               [NUM_NODES];
  bit                      init_due                 [NUM_NODES];
  bit                      moved_now                [NUM_NODES];
  bit                      init_start_now           [NUM_NODES];
  int                      refresh_anchor           [NUM_NODES];
  int                      pick_pointer = 0;
  int                      pick_expected = -1;
  int                      backlog_due_cycle        [        $];
  int                      backlog_due_dest         [        $];
  int                      backlog_due_value        [        $];
  int                      sent_check_cycle         [        $];
  int                      event_dest               [        $];
  int                      sent_check_dest          [        $];
  int                      sent_check_value         [        $];

  // Bound on a due STATUS: per flow the stamp of the first trigger that no
  // STATUS carries yet, the trigger carried by the STATUS in the output
  // register, and the stalled cycles of the output (valid, not ready)
  int                      trigger_cycle            [NUM_NODES];
  int                      trigger_stalls           [NUM_NODES];
  int                      held_cycle = -1;
  int                      held_stalls = 0;
  int                      held_dest = 0;
  int                      stall_count = 0;
  int                      stalls_before_now = 0;
  int                      stalls_before_last = 0;
  longint                  triggers_served = 0;
  int                      trigger_worst = 0;

  // Peer receiver
  bit      [  COUNT_W-1:0] peer_granted             [NUM_NODES];
  bit      [  COUNT_W-1:0] peer_expected            [NUM_NODES];
  bit                      peer_up                  [NUM_NODES];
  int                      credit_due_cycle         [        $];
  int                      credit_due_dest          [        $];
  int                      credit_due_limit         [        $];
  int                      credit_due_base          [        $];
  bit                      credit_due_ack           [        $];
  bit                      credit_due_resync        [        $];

  // Counts
  longint                  cells_sent = 0;
  longint                  no_credit_drops = 0;
  longint                  flow_down_drops = 0;
  longint                  pulses = 0;
  longint                  statuses = 0;
  longint                  init_statuses = 0;
  longint                  acks = 0;
  longint                  resyncs = 0;
  longint                  credit_pairs = 0;
  longint                  down_credits = 0;
  int                      reset_cycle = -1000;
  longint                  same_dest_pairs = 0;
  longint                  last_credit_splits = 0;
  longint                  measure_cycles = 0;
  longint                  measure_both_ready = 0;
  longint                  measure_both_taken = 0;

  function automatic int rand_range(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // a is newer than b modulo 2^16
  function automatic bit newer(bit [COUNT_W-1:0] a, bit [COUNT_W-1:0] b);
    bit [COUNT_W-1:0] difference = a - b;
    return (difference != 0) && (difference <= 16'h8000);
  endfunction

  function automatic int state_of(int dest);
    return int'(tx_flow_state[dest*STATE_W+:STATE_W]);
  endfunction

  // A flow timer loaded in cycle L runs out in cycle L + timer_cycles(), and
  // the flow changes state at the end of that cycle
  function automatic int timer_cycles();
    return ((cfg_quiet_time == 0) ? 1 : int'(cfg_quiet_time)) + 1;
  endfunction

  function automatic bit disabled_now(int dest);
    return !cfg_peer_enable[dest] || !node_active || (dest == int'(cfg_node_id));
  endfunction

  task automatic reset_model();
    for (int dest = 0; dest < NUM_NODES; dest++) begin
      state_prev[dest]         = DOWN;
      disabled_prev[dest]      = 1'b1;
      ack_prev[dest]           = 1'b0;
      resync_prev[dest]        = 1'b0;
      load_cycle[dest]         = cycle + 1;
      wait_cycle[dest]         = cycle + 1;
      limit_model[dest]        = '0;
      sent_model[dest]         = '0;
      sent_start[dest]         = '0;
      sent_start_prev[dest]    = '0;
      issued_model[dest]       = '0;
      pulse_wait[dest]         = 0;
      raise_cycle[dest]        = -1;
      upstream_credits[dest]   = 0;
      overdrawn[dest]          = 1'b0;
      number_model[dest]       = '0;
      status_sent[dest]        = '0;
      status_backlog[dest]     = '0;
      backlog_model[dest]      = '0;
      backlog_start[dest]      = '0;
      backlog_start_prev[dest] = '0;
      last_load[dest]          = cycle;
      init_entry[dest]         = -1;
      reason[dest]             = 1'b0;
      reason_cycle[dest]       = 0;
      reason_latest[dest]      = 0;
      peer_up[dest]            = 1'b0;
      status_due[dest]         = 1'b0;
      init_due[dest]           = 1'b0;
      moved_now[dest]          = 1'b0;
      refresh_anchor[dest]     = cycle + 1;
      moves_sent_cycle[dest].delete();
      moves_sent_value[dest].delete();
      moves_backlog_cycle[dest].delete();
      moves_backlog_value[dest].delete();
      moves_backlog_old[dest].delete();
      trigger_cycle[dest] = -1;
    end
    held_cycle    = -1;
    pick_pointer  = 0;
    pick_expected = -1;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_prev_valid[lane]    = 1'b0;
      outcome_prev_valid[lane] = 1'b0;
    end
    handshakes_prev = 0;
    ready_expected = '0;
    queue_count = 0;
    status_valid_prev = 1'b0;
    status_taken_prev = 1'b0;
    backlog_due_cycle.delete();
    backlog_due_dest.delete();
    backlog_due_value.delete();
    sent_check_cycle.delete();
    event_dest.delete();
    foreach (credit_taken[lane]) credit_taken[lane].valid = 1'b0;
    sent_check_dest.delete();
    sent_check_value.delete();
  endtask

  // The first reason since the last STATUS bounds the wait, and the latest
  // decides whether a STATUS loaded since then covers it
  task automatic set_reason(int dest);
    moved_now[dest] = 1'b1;
    if (!reason[dest]) reason_cycle[dest] = cycle;
    reason[dest] = 1'b1;
    reason_latest[dest] = cycle;
  endtask

  // ---------------------------------------------------------------------------
  // Flow state transitions
  // ---------------------------------------------------------------------------
  task automatic check_states();
    for (int dest = 0; dest < NUM_NODES; dest++) begin
      int old_state = state_prev[dest];
      int new_state = state_of(dest);
      string name = $sformatf("flow %0d %0d -> %0d", dest, old_state, new_state);
      if (disabled_prev[dest]) begin
        if (new_state != DOWN) fail({name, ": disabled flow not DOWN"});
      end else if (old_state == UP && resync_prev[dest]) begin
        if (new_state != DOWN) fail({name, ": RESYNC in UP did not take the flow DOWN"});
      end else if (old_state == INIT && ack_prev[dest]) begin
        if (new_state != WAIT) fail({name, ": ACK in INIT did not enter WAIT"});
      end else begin
        case (old_state)
          DOWN: begin
            bit over = (cycle - 1) - load_cycle[dest] >= timer_cycles();
            if (new_state == INIT && !over) fail({name, ": INIT before the quiet time"});
            if (new_state != DOWN && new_state != INIT) fail({name, ": illegal transition"});
            if (new_state == DOWN && over) fail({name, ": quiet time over but flow still DOWN"});
          end
          INIT: if (new_state != INIT) fail({name, ": INIT left without ACK or disable"});
          WAIT: begin
            bit over = (cycle - 1) - wait_cycle[dest] >= timer_cycles();
            if (new_state == UP && !over) fail({name, ": UP before the wait time"});
            if (new_state != WAIT && new_state != UP) fail({name, ": illegal transition"});
            if (new_state == WAIT && over) fail({name, ": wait time over but flow still WAIT"});
          end
          default: if (new_state != UP) fail({name, ": UP left without RESYNC or disable"});
        endcase
      end
      if (m_dest_up[dest] !== (new_state == UP)) begin
        fail($sformatf("flow %0d m_dest_up %0b in state %0d", dest, m_dest_up[dest], new_state));
      end

      // Entries
      if (new_state == UP && old_state != UP) issued_model[dest] = sent_model[dest];
      if (new_state == INIT && old_state != INIT) init_entry[dest] = cycle;
      if (new_state != UP) begin
        upstream_credits[dest] = 0;
        pulse_wait[dest] = 0;
        raise_cycle[dest] = -1;
        overdrawn[dest] = 1'b0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Credit pulses
  // ---------------------------------------------------------------------------
  task automatic check_pulses();
    for (int dest = 0; dest < NUM_NODES; dest++) begin
      bit owed = (state_of(dest) == UP) && (issued_model[dest] != limit_model[dest]);
      if (m_credit[dest]) begin
        pulses++;
        if (state_of(dest) != UP) fail($sformatf("credit pulse for flow %0d not UP", dest));
        else if (!owed) fail($sformatf("credit pulse for flow %0d beyond its limit", dest));
        else begin
          issued_model[dest] = issued_model[dest] + 1'b1;
          upstream_credits[dest]++;
          if (raise_cycle[dest] >= 0) begin
            if (cycle - raise_cycle[dest] > PULSE_LATENCY) begin
              fail($sformatf(
                   "flow %0d first pulse %0d cycles after its CREDIT",
                   dest,
                   cycle - raise_cycle[dest]
                   ));
            end
            raise_cycle[dest] = -1;
          end
        end
        pulse_wait[dest] = 0;
      end else if (owed) begin
        pulse_wait[dest]++;
        if (pulse_wait[dest] > PULSE_GAP) begin
          fail($sformatf(
               "flow %0d owes %0d pulses but gives none",
               dest,
               16'(limit_model[dest] - issued_model[dest])
               ));
          pulse_wait[dest] = 0;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Policing of last cycle's lane cells
  // ---------------------------------------------------------------------------
  task automatic police();
    for (int lane = 0; lane < LANES; lane++) begin
      int dest = lane_prev_dest[lane];
      bit expect_cell = 1'b0;
      outcome_prev_valid[lane] = lane_prev_valid[lane];
      outcome_prev_dest[lane]  = dest;
      if (lane_prev_valid[lane]) begin
        if (state_of(dest) != UP) begin
          outcome_prev[lane] = FLOW_DOWN;
          flow_down_drops++;
        end else if (!newer(limit_model[dest], sent_model[dest])) begin
          outcome_prev[lane] = NO_CREDIT;
          no_credit_drops++;
          if (lane == 1 && lane_prev_valid[0] && lane_prev_dest[0] == dest &&
              outcome_prev[0] == SENT) begin
            last_credit_splits++;
          end
        end else begin
          outcome_prev[lane] = SENT;
          expect_cell = 1'b1;
        end
        // Cells sent without a credit use up the credits of later ones
        if (!lane_prev_credit[lane] && outcome_prev[lane] == SENT) overdrawn[dest] = 1'b1;
        if (lane_prev_credit[lane] && outcome_prev[lane] == NO_CREDIT && !overdrawn[dest]) begin
          fail($sformatf("lane %0d cell with a credit dropped for NO_CREDIT", lane));
        end
      end

      if (cell_valid[lane] !== expect_cell) begin
        fail($sformatf("cell lane %0d valid %0b, expected %0b", lane, cell_valid[lane], expect_cell
             ));
      end else if (expect_cell) begin
        if (cell_dest[lane*NODE_W+:NODE_W] !== NODE_W'(dest) ||
            cell_seq[lane*COUNT_W+:COUNT_W] !== sent_model[dest] ||
            cell_eop[lane] !== lane_prev_eop[lane] ||
            cell_data[lane*DATA_W+:DATA_W] !== lane_prev_data[lane]) begin
          fail($sformatf(
               "cell lane %0d dest %0d seq %0d, expected dest %0d seq %0d",
               lane,
               cell_dest[lane*NODE_W+:NODE_W],
               cell_seq[lane*COUNT_W+:COUNT_W],
               dest,
               sent_model[dest]
               ));
        end
        sent_model[dest] = sent_model[dest] + 1'b1;
        peer_expected[dest] = sent_model[dest];
        cells_sent++;
        sent_check_cycle.push_back(cycle);
        sent_check_dest.push_back(dest);
        sent_check_value.push_back(int'(sent_model[dest]));
        moves_sent_cycle[dest].push_back(cycle);
        moves_sent_value[dest].push_back(int'(sent_model[dest]));
        if (sent_trigger(dest, int'(sent_model[dest]))) note_trigger(dest, cycle);
      end
    end
    if (lane_prev_valid[0] && lane_prev_valid[1] && lane_prev_dest[0] == lane_prev_dest[1]) begin
      same_dest_pairs++;
    end
    if ($countones(cell_valid) > int'(cell_room)) fail("cells presented above cell_room");
  endtask

  // Events are registered one cycle after the policing
  task automatic check_events();
    for (int lane = 0; lane < LANES; lane++) begin
      if (tx_event_valid[lane] !== outcome_prev_valid[lane]) begin
        fail($sformatf(
             "event lane %0d valid %0b, expected %0b",
             lane,
             tx_event_valid[lane],
             outcome_prev_valid[lane]
             ));
      end else if (outcome_prev_valid[lane]) begin
        if (tx_event_kind[lane*EVENT_W+:EVENT_W] !== EVENT_W'(outcome_prev[lane]) ||
            tx_event_dest[lane*NODE_W+:NODE_W] !== NODE_W'(outcome_prev_dest[lane])) begin
          fail($sformatf(
               "event lane %0d kind %0d dest %0d, expected %0d %0d",
               lane,
               tx_event_kind[lane*EVENT_W+:EVENT_W],
               tx_event_dest[lane*NODE_W+:NODE_W],
               outcome_prev[lane],
               outcome_prev_dest[lane]
               ));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Received CREDITs of this cycle
  // ---------------------------------------------------------------------------
  // The unit registers CREDITs on entry, so last cycle's CREDITs meet this
  // cycle's flow states
  task automatic apply_credits();
    for (int dest = 0; dest < NUM_NODES; dest++) begin
      int state = state_of(dest);
      bit hit[LANES];
      bit usable[LANES];
      bit [COUNT_W-1:0] limit[LANES];
      bit any_ack = 1'b0;
      ack_prev[dest] = 1'b0;
      resync_prev[dest] = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        hit[lane] = credit_taken[lane].valid && credit_taken[lane].src == dest;
        usable[lane] = hit[lane] && !credit_taken[lane].resync;
        limit[lane] = credit_taken[lane].limit;
        if (hit[lane] && credit_taken[lane].resync && state == UP) resync_prev[dest] = 1'b1;
        if (usable[lane] && credit_taken[lane].ack) any_ack = 1'b1;
      end
      if (hit[0] && hit[1]) credit_pairs++;
      if (state == DOWN && (hit[0] || hit[1]) && cycle - reset_cycle < 40) down_credits++;

      if ((state == INIT || state == WAIT) && any_ack) begin
        int chosen;
        bit [COUNT_W-1:0] new_limit;
        if (usable[0] && credit_taken[0].ack && usable[1] && credit_taken[1].ack) begin
          chosen = newer(limit[1], limit[0]) ? 1 : 0;
        end else begin
          chosen = (usable[1] && credit_taken[1].ack) ? 1 : 0;
        end
        new_limit = limit[chosen];
        if (usable[1-chosen] && newer(limit[1-chosen], new_limit)) new_limit = limit[1-chosen];
        sent_model[dest]  = credit_taken[chosen].base;
        limit_model[dest] = new_limit;
        if (state == INIT) ack_prev[dest] = 1'b1;
      end else if (state == WAIT || state == UP) begin
        bit found = 1'b0;
        bit [COUNT_W-1:0] best = '0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (usable[lane] && (!found || newer(limit[lane], best))) begin
            best  = limit[lane];
            found = 1'b1;
          end
        end
        if (found && newer(best, limit_model[dest])) begin
          if (state == UP && limit_model[dest] == issued_model[dest]) begin
            raise_cycle[dest] = cycle - 1;
          end
          limit_model[dest] = best;
        end
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      credit_taken[lane].valid = credit_in_valid[lane];
      credit_taken[lane].src = int'(credit_in_src[lane*NODE_W+:NODE_W]);
      credit_taken[lane].limit = credit_in_limit[lane*COUNT_W+:COUNT_W];
      credit_taken[lane].base = credit_in_base[lane*COUNT_W+:COUNT_W];
      credit_taken[lane].ack = credit_in_ack[lane];
      credit_taken[lane].resync = credit_in_resync[lane];
    end
  endtask

  // ---------------------------------------------------------------------------
  // Timers, reasons for STATUS, and last cycle's records
  // ---------------------------------------------------------------------------
  task automatic update_flows();
    int state;
    for (int dest = 0; dest < NUM_NODES; dest++) begin
      state = state_of(dest);
      disabled_prev[dest] = disabled_now(dest);
      if (disabled_prev[dest] || resync_prev[dest]) load_cycle[dest] = cycle;
      if (ack_prev[dest] && !disabled_prev[dest]) wait_cycle[dest] = cycle;
      if (state == DOWN) reason[dest] = 1'b0;
      state_prev[dest] = state;
    end

    // Events found last cycle raise a request now, unless the flow is DOWN
    // or picked now, since the pick carries what the event saw
    foreach (event_dest[index]) begin
      int dest = event_dest[index];
      if (state_of(dest) != DOWN && pick_expected != dest) set_reason(dest);
    end
    event_dest.delete();

    // Sent counts checked against the status step one cycle after policing.
    // A pick of this cycle already carries the count.
    while (sent_check_cycle.size() > 0 && sent_check_cycle[0] < cycle) begin
      int dest = sent_check_dest.pop_front();
      int value = sent_check_value.pop_front();
      bit [COUNT_W-1:0] moved = COUNT_W'(value) - status_sent[dest];
      void'(sent_check_cycle.pop_front());
      if (moved != 0 && moved >= cfg_status_step && pick_expected != dest) begin
        event_dest.push_back(dest);
      end
    end

    // Backlog reports are checked one cycle after they are given, against
    // the backlog that a pick of this cycle carries
    while (backlog_due_cycle.size() > 0 && backlog_due_cycle[0] <= cycle) begin
      int dest = backlog_due_dest.pop_front();
      bit [BACKLOG_W-1:0] value = BACKLOG_W'(backlog_due_value.pop_front());
      bit [BACKLOG_W-1:0] last;
      bit [BACKLOG_W-1:0] moved;
      void'(backlog_due_cycle.pop_front());
      last  = (pick_expected == dest) ? backlog_model[dest] : status_backlog[dest];
      moved = (value >= last) ? value - last : last - value;
      if (((value == 0) != (backlog_model[dest] == 0)) ||
          (moved != 0 && moved >= cfg_status_step)) begin
        event_dest.push_back(dest);
      end
      moves_backlog_cycle[dest].push_back(cycle);
      moves_backlog_value[dest].push_back(int'(value));
      moves_backlog_old[dest].push_back(int'(backlog_model[dest]));
      if (backlog_trigger(dest, int'(value), int'(backlog_model[dest]))) note_trigger(dest, cycle);
      backlog_model[dest] = value;
    end
  endtask

  // ---------------------------------------------------------------------------
  // STATUS messages
  // ---------------------------------------------------------------------------
  // A STATUS is due for a flow in WAIT or UP once a cell moves SENT at least
  // STATUS_STEP past the count its last STATUS carried, or a report moves the
  // backlog across zero or at least STATUS_STEP from the backlog it carried
  function automatic bit sent_trigger(int dest, int value);
    bit [COUNT_W-1:0] moved = COUNT_W'(value) - status_sent[dest];
    return (moved != 0) && (moved >= cfg_status_step);
  endfunction

  function automatic bit backlog_trigger(int dest, int value, int old);
    int last = int'(status_backlog[dest]);
    int moved = (value >= last) ? value - last : last - value;
    return ((value == 0) != (old == 0)) || (moved != 0 && moved >= int'(cfg_status_step));
  endfunction

  // Stamps are this cycle or the last one
  task automatic note_trigger(int dest, int stamp);
    int state = state_of(dest);
    if ((state == WAIT || state == UP) && trigger_cycle[dest] < 0) begin
      trigger_cycle[dest]  = stamp;
      trigger_stalls[dest] = (stamp == cycle) ? stalls_before_now : stalls_before_last;
    end
  endtask

  task automatic count_stalls();
    stalls_before_last = stalls_before_now;
    stalls_before_now  = stall_count;
    if (status_msg_valid && !status_msg_ready) stall_count++;
  endtask

  // A STATUS loaded in cycle L carries the triggers stamped before L. Moves
  // from L on are judged again against the counts it carried.
  task automatic load_triggers(int dest, int loaded);
    int first = -1;
    if (trigger_cycle[dest] >= 0 && trigger_cycle[dest] < loaded) begin
      held_cycle  = trigger_cycle[dest];
      held_stalls = trigger_stalls[dest];
      held_dest   = dest;
    end else begin
      held_cycle = -1;
    end
    trigger_cycle[dest] = -1;
    foreach (moves_sent_cycle[dest][index]) begin
      int stamp = moves_sent_cycle[dest][index];
      bit trigger = sent_trigger(dest, moves_sent_value[dest][index]);
      if (trigger && (first < 0 || stamp < first)) first = stamp;
    end
    foreach (moves_backlog_cycle[dest][index]) begin
      int stamp = moves_backlog_cycle[dest][index];
      int value = moves_backlog_value[dest][index];
      bit trigger = backlog_trigger(dest, value, moves_backlog_old[dest][index]);
      if (trigger && (first < 0 || stamp < first)) first = stamp;
    end
    if (first >= 0) note_trigger(dest, first);
  endtask

  // Moves are stamped two cycles after their port cycle and a handshake is
  // seen one cycle after it, so cycle - stamp runs from the first cycle with
  // the new count to the handshake
  task automatic check_triggers();
    if (status_msg_valid && status_msg_ready && held_cycle >= 0) begin
      int late = (cycle - held_cycle) - (stall_count - held_stalls);
      triggers_served++;
      if (late > trigger_worst) trigger_worst = late;
      if (late > STATUS_DUE_BOUND) begin
        fail($sformatf(
             "flow %0d STATUS due since cycle %0d left after %0d cycles, %0d stalled, bound %0d",
             held_dest,
             held_cycle,
             cycle - held_cycle,
             stall_count - held_stalls,
             STATUS_DUE_BOUND
             ));
      end
      held_cycle = -1;
    end
    if (held_cycle >= 0 &&
        (cycle - held_cycle) - (stall_count - held_stalls) > STATUS_DUE_BOUND) begin
      fail($sformatf(
           "flow %0d STATUS due since cycle %0d held past the bound", held_dest, held_cycle));
      held_cycle = -1;
    end
    for (int dest = 0; dest < NUM_NODES; dest++) begin
      if (trigger_cycle[dest] < 0) continue;
      if (state_of(dest) == DOWN) begin
        trigger_cycle[dest] = -1;
      end else if ((cycle - trigger_cycle[dest]) - (stall_count - trigger_stalls[dest]) >
                   STATUS_DUE_BOUND) begin
        fail($sformatf(
             "flow %0d STATUS due since cycle %0d not loaded: sent %0d of %0d, backlog %0d of %0d",
             dest,
             trigger_cycle[dest],
             sent_model[dest],
             status_sent[dest],
             backlog_model[dest],
             status_backlog[dest]
             ));
        trigger_cycle[dest] = -1;
      end
    end
  endtask

  // A STATUS loaded in cycle L carries the cells policed before L and the
  // reports compared before L. It is due when one of them crossed zero or
  // moved STATUS_STEP away from the counts of the STATUS before it.
  function automatic bit moved_since_status(int dest, int loaded);
    for (int index = 0; index < moves_sent_cycle[dest].size(); index++) begin
      bit [COUNT_W-1:0] moved = COUNT_W'(moves_sent_value[dest][index]) - status_sent[dest];
      if (moves_sent_cycle[dest][index] >= loaded) break;
      if (moved != 0 && moved >= cfg_status_step) return 1'b1;
    end
    for (int index = 0; index < moves_backlog_cycle[dest].size(); index++) begin
      int value = moves_backlog_value[dest][index];
      int moved = (value >= int'(status_backlog[dest])) ? value - int'(status_backlog[dest]) :
          int'(status_backlog[dest]) - value;
      if (moves_backlog_cycle[dest][index] >= loaded) break;
      if ((value == 0) != (moves_backlog_old[dest][index] == 0)) return 1'b1;
      if (moved != 0 && moved >= int'(cfg_status_step)) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic forget_moves(int dest, int loaded);
    while (moves_sent_cycle[dest].size() > 0 && moves_sent_cycle[dest][0] < loaded) begin
      void'(moves_sent_cycle[dest].pop_front());
      void'(moves_sent_value[dest].pop_front());
    end
    while (moves_backlog_cycle[dest].size() > 0 && moves_backlog_cycle[dest][0] < loaded) begin
      void'(moves_backlog_cycle[dest].pop_front());
      void'(moves_backlog_value[dest].pop_front());
      void'(moves_backlog_old[dest].pop_front());
    end
  endtask

  task automatic check_status();
    bit fresh = status_msg_valid && (!status_valid_prev || status_taken_prev);
    // A STATUS not taken is withdrawn when the node stops being active, and
    // none is offered while it stays inactive
    if (!status_msg_valid && status_valid_prev && !status_taken_prev) begin
      if (active_prev) fail("STATUS withdrawn before ready");
      else withdrawn_statuses++;
      held_cycle = -1;
    end
    if (!active_prev && status_msg_valid)
      fail("STATUS offered after the node stopped being active");
    if (fresh != (pick_expected >= 0)) begin
      fail($sformatf(
           "STATUS %s, expected %s",
           fresh ? "loaded" : "not loaded",
           (pick_expected >= 0) ? $sformatf(
               "flow %0d", pick_expected
           ) : "none"
           ));
    end else if (fresh && int'(status_msg_dest) != pick_expected) begin
      fail($sformatf(
           "STATUS for flow %0d, round robin expected flow %0d", status_msg_dest, pick_expected));
    end
    if (fresh) begin
      int dest = int'(status_msg_dest);
      int loaded = cycle - 1;
      int old_state = state_prev[dest];
      bit refresh = (loaded - last_load[dest]) >= int'(cfg_refresh_period);
      statuses++;
      if (old_state == DOWN) fail($sformatf("STATUS for flow %0d loaded while DOWN", dest));
      if (status_msg_init !== (old_state == INIT)) begin
        fail($sformatf("STATUS for flow %0d init %0b in state %0d", dest, status_msg_init, old_state
             ));
      end
      if (status_msg_number !== COUNT_W'(number_model[dest] + 1'b1)) begin
        fail($sformatf(
             "STATUS for flow %0d number %0d, expected %0d",
             dest,
             status_msg_number,
             number_model[dest] + 1'b1
             ));
      end
      if (status_msg_sent !== sent_start_prev[dest]) begin
        fail($sformatf(
             "STATUS for flow %0d sent %0d, expected %0d",
             dest,
             status_msg_sent,
             sent_start_prev[dest]
             ));
      end
      if (status_msg_backlog !== backlog_start_prev[dest]) begin
        fail($sformatf(
             "STATUS for flow %0d backlog %0d, expected %0d",
             dest,
             status_msg_backlog,
             backlog_start_prev[dest]
             ));
      end
      if (old_state == INIT) begin
        init_statuses++;
        if (!(init_entry[dest] > last_load[dest]) && !refresh) begin
          fail($sformatf("INIT STATUS for flow %0d without entry or refresh", dest));
        end
      end else if (old_state == WAIT || old_state == UP) begin
        if (!(reason[dest] && reason_cycle[dest] < loaded) && !refresh) begin
          fail($sformatf("STATUS for flow %0d without a reason", dest));
        end
        if (!refresh && !moved_since_status(dest, loaded)) begin
          fail($sformatf(
               "STATUS for flow %0d number %0d not due: sent %0d backlog %0d, last STATUS %0d and %0d",
               dest,
               status_msg_number,
               status_msg_sent,
               status_msg_backlog,
               status_sent[dest],
               status_backlog[dest]
               ));
        end
      end
      number_model[dest] = status_msg_number;
      status_sent[dest] = status_msg_sent;
      status_backlog[dest] = status_msg_backlog;
      last_load[dest] = loaded;
      forget_moves(dest, loaded);
      load_triggers(dest, loaded);
      if (reason[dest] && reason_latest[dest] < loaded) reason[dest] = 1'b0;
      else if (reason[dest]) reason_cycle[dest] = reason_latest[dest];

      // The peer answers every INIT with an ACK, sometimes joined in the same
      // cycle by a second ACK or a plain CREDIT, on either lane
      if (status_msg_init) begin
        int delay = rand_range(2, ack_delay_max);
        bit second = (rand_range(1, 100) <= double_ack_percent);
        bit second_first = second && (rand_range(0, 1) == 1);
        bit [COUNT_W-1:0] base = peer_expected[dest] + COUNT_W'(rand_range(0, 2));
        bit [COUNT_W-1:0] limit = peer_granted[dest] + COUNT_W'(rand_range(-3, 5));
        bit second_ack = (rand_range(0, 1) == 1);
        if (newer(base, limit)) limit = base;
        peer_up[dest] = 1'b1;
        if (second_first) queue_credit(cycle + delay, dest, limit, base, second_ack, 1'b0);
        queue_credit(cycle + delay, dest, peer_granted[dest], peer_expected[dest], 1'b1, 1'b0);
        if (second && !second_first)
          queue_credit(cycle + delay, dest, limit, base, second_ack, 1'b0);
        if (second && newer(limit, peer_granted[dest])) peer_granted[dest] = limit;
        acks++;
      end
    end

    // Every flow that needs a STATUS gets one in time
    for (int dest = 0; dest < NUM_NODES; dest++) begin
      int state = state_of(dest);
      if (state == INIT && state_prev[dest] == INIT) begin
        if (init_entry[dest] > last_load[dest] && cycle - init_entry[dest] > status_bound) begin
          fail($sformatf("flow %0d in INIT without its INIT STATUS", dest));
          init_entry[dest] = cycle;
        end
      end
      if ((state == INIT || state == WAIT || state == UP) &&
          cycle - last_load[dest] > int'(cfg_refresh_period) + status_bound &&
          cycle - init_entry[dest] > status_bound) begin
        fail($sformatf("flow %0d without a STATUS for a refresh period", dest));
        last_load[dest] = cycle;
      end
      if ((state == WAIT || state == UP) && reason[dest] &&
          cycle - reason_cycle[dest] > status_bound && cycle - wait_cycle[dest] > status_bound) begin
        fail($sformatf("flow %0d STATUS reason at cycle %0d not served", dest, reason_cycle[dest]));
        reason[dest] = 1'b0;
      end
    end
    check_triggers();
    status_valid_prev = status_msg_valid;
    status_taken_prev = status_msg_valid && status_msg_ready;
    active_prev = node_active;
  endtask

  // ---------------------------------------------------------------------------
  // The STATUS pick of this cycle, round robin over the eligible flows
  // ---------------------------------------------------------------------------
  function automatic bit refresh_due(int dest);
    return cycle - refresh_anchor[dest] >= int'(cfg_refresh_period) + 1;
  endfunction

  task automatic predict_pick();
    bit free = !status_msg_valid || status_msg_ready;
    bit eligible[NUM_NODES];
    pick_expected = -1;
    for (int dest = 0; dest < NUM_NODES; dest++) begin
      int state = state_of(dest);
      bit start = (state == INIT) && (state_prev[dest] != INIT);
      init_start_now[dest] = start;
      if (state == INIT) eligible[dest] = init_due[dest] || start || refresh_due(dest);
      else eligible[dest] = (state != DOWN) && (status_due[dest] || refresh_due(dest));
    end
    if (free && node_active) begin
      for (int offset = 0; offset < NUM_NODES && pick_expected < 0; offset++) begin
        int dest = (pick_pointer + offset) % NUM_NODES;
        if (eligible[dest]) pick_expected = dest;
      end
    end
    if (pick_expected >= 0) pick_pointer = (pick_expected + 1) % NUM_NODES;
  endtask

  // Due flags at the end of the cycle, once this cycle's events are known
  task automatic update_dues();
    for (int dest = 0; dest < NUM_NODES; dest++) begin
      int state = state_of(dest);
      bit picked = (pick_expected == dest);
      bit start = init_start_now[dest];
      if (state == DOWN || picked) status_due[dest] = 1'b0;
      else if (moved_now[dest]) status_due[dest] = 1'b1;
      if (state != INIT || picked) init_due[dest] = 1'b0;
      else if (start) init_due[dest] = 1'b1;
      if (picked) refresh_anchor[dest] = cycle;
      moved_now[dest] = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Lane ready and the link transmit queue
  // ---------------------------------------------------------------------------
  task automatic check_ready();
    int handshakes = $countones(s_tx_valid & s_tx_ready);
    int room;
    if (s_tx_ready !== ready_expected) begin
      fail($sformatf("s_tx_ready %b, expected %b", s_tx_ready, ready_expected));
    end
    if (cycle >= warmup_cycles && full_rate) begin
      measure_cycles++;
      if (s_tx_ready == 2'b11) measure_both_ready++;
      if ((s_tx_valid & s_tx_ready) == 2'b11) measure_both_taken++;
    end
    room = int'(cell_room) - handshakes_prev - handshakes;
    ready_expected = (room >= 2) ? 2'b11 : (room == 1) ? 2'b01 : 2'b00;
    handshakes_prev = handshakes;
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  task automatic drive_lanes();
    logic [LANES-1:0] valid_next = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      bit taken = s_tx_valid[lane] && s_tx_ready[lane];
      lane_prev_valid[lane] = taken;
      lane_prev_credit[lane] = lane_drive_credit[lane];
      lane_prev_dest[lane] = int'(s_tx_dest[lane*NODE_W+:NODE_W]);
      lane_prev_eop[lane] = s_tx_eop[lane];
      lane_prev_data[lane] = s_tx_data[lane*DATA_W+:DATA_W];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (s_tx_valid[lane] && !s_tx_ready[lane]) begin
        valid_next[lane] = 1'b1;
        continue;
      end
      if (rand_range(1, 100) <= (full_rate ? 100 : send_percent)) begin
        int dest = -1;
        bit credit = 1'b0;
        for (int attempt = 0; attempt < 8 && dest < 0; attempt++) begin
          int pick = rand_range(0, active_dests - 1);
          if (upstream_credits[pick] > 0) dest = pick;
        end
        if (dest >= 0) begin
          credit = 1'b1;
          upstream_credits[dest]--;
        end else if (rand_range(1, 100) <= overdraw_percent) begin
          dest = rand_range(0, active_dests - 1);
        end else if (rand_range(1, 100) <= down_send_percent) begin
          dest = rand_range(0, NUM_NODES - 1);
        end
        if (dest >= 0) begin
          valid_next[lane] = 1'b1;
          lane_drive_credit[lane] = credit;
          s_tx_dest[lane*NODE_W+:NODE_W] <= NODE_W'(dest);
          s_tx_eop[lane] <= 1'($urandom);
          s_tx_data[lane*DATA_W+:DATA_W] <= DATA_W'({$urandom, $urandom});
        end
      end
    end
    s_tx_valid <= valid_next;
  endtask

  // Cells written this cycle leave the queue from the next cycle on
  task automatic drive_queue();
    int pops = 0;
    for (int index = 0; index < 2; index++) begin
      if (full_rate || rand_range(1, 100) <= pop_percent) pops++;
    end
    if (pops > queue_count) pops = queue_count;
    queue_count = queue_count - pops + $countones(cell_valid);
    if (queue_count > QUEUE_DEPTH) fail("link transmit queue overflow");
    cell_room <= ROOM_W'(QUEUE_DEPTH - queue_count);
  endtask

  function automatic bit ack_in_flight();
    foreach (credit_due_ack[index]) if (credit_due_ack[index]) return 1'b1;
    return 1'b0;
  endfunction

  task automatic queue_credit(int due, int dest, bit [COUNT_W-1:0] limit, bit [COUNT_W-1:0] base,
                              bit ack, bit resync);
    credit_due_cycle.push_back(due);
    credit_due_dest.push_back(dest);
    credit_due_limit.push_back(int'(limit));
    credit_due_base.push_back(int'(base));
    credit_due_ack.push_back(ack);
    credit_due_resync.push_back(resync);
  endtask

  task automatic drive_peer();
    int sent_now = 0;
    logic [LANES-1:0] valid_next = '0;

    // New grants and repeated or old CREDITs
    if (rand_range(1, 100) <= grant_percent) begin
      int dest = rand_range(0, active_dests - 1);
      if (peer_up[dest]) begin
        bit [COUNT_W-1:0] ceiling = peer_expected[dest] + COUNT_W'(WINDOW);
        bit [COUNT_W-1:0] grant = peer_granted[dest] + COUNT_W'(rand_range(0, grant_max));
        bit [COUNT_W-1:0] limit;
        if (newer(grant, ceiling)) grant = ceiling;
        if (newer(grant, peer_granted[dest])) peer_granted[dest] = grant;
        limit = peer_granted[dest];
        if (rand_range(1, 100) <= old_credit_percent) limit = limit - COUNT_W'(rand_range(1, 40));
        credit_due_cycle.push_back(cycle + rand_range(0, 6));
        credit_due_dest.push_back(dest);
        credit_due_limit.push_back(int'(limit));
        credit_due_base.push_back(int'($urandom_range(0, 65535)));
        credit_due_ack.push_back(1'b0);
        credit_due_resync.push_back(1'b0);
      end
    end
    if (resync_per_mille > 0 && rand_range(1, 1000) <= resync_per_mille) begin
      int dest = rand_range(0, active_dests - 1);
      peer_up[dest] = 1'b0;
      credit_due_cycle.push_back(cycle + rand_range(0, 6));
      credit_due_dest.push_back(dest);
      credit_due_limit.push_back(int'($urandom_range(0, 65535)));
      credit_due_base.push_back(int'($urandom_range(0, 65535)));
      credit_due_ack.push_back(1'($urandom));
      credit_due_resync.push_back(1'b1);
      resyncs++;
    end

    // Up to two due CREDITs per cycle
    for (int index = 0; index < credit_due_cycle.size() && sent_now < LANES; index++) begin
      if (credit_due_cycle[index] <= cycle) begin
        int lane = sent_now;
        valid_next[lane] = 1'b1;
        credit_in_src[lane*NODE_W+:NODE_W] <= NODE_W'(credit_due_dest[index]);
        credit_in_limit[lane*COUNT_W+:COUNT_W] <= COUNT_W'(credit_due_limit[index]);
        credit_in_base[lane*COUNT_W+:COUNT_W] <= COUNT_W'(credit_due_base[index]);
        credit_in_ack[lane] <= credit_due_ack[index];
        credit_in_resync[lane] <= credit_due_resync[index];
        credit_due_cycle.delete(index);
        credit_due_dest.delete(index);
        credit_due_limit.delete(index);
        credit_due_base.delete(index);
        credit_due_ack.delete(index);
        credit_due_resync.delete(index);
        index--;
        sent_now++;
      end
    end
    credit_in_valid <= valid_next;
  endtask

  task automatic drive_other();
    s_backlog_valid <= 1'b0;
    if (rand_range(1, 100) <= backlog_percent) begin
      int dest = rand_range(0, active_dests - 1);
      int value = (rand_range(0, 3) == 0) ? 0 : rand_range(0, backlog_max);
      s_backlog_valid <= 1'b1;
      s_backlog_dest  <= NODE_W'(dest);
      s_backlog_cells <= BACKLOG_W'(value);
      backlog_due_cycle.push_back(cycle + 2);
      backlog_due_dest.push_back(dest);
      backlog_due_value.push_back(value);
    end
    status_msg_ready <= (rand_range(1, 100) <= status_ready_percent);
    // Peers and the node are disabled for a while, then enabled again
    if (peer_toggle_per_mille > 0 && rand_range(1, 1000) <= peer_toggle_per_mille) begin
      int dest = rand_range(0, active_dests - 1);
      cfg_peer_enable[dest] <= 1'b0;
      peer_up[dest]   = 1'b0;
      peer_back[dest] = cycle + rand_range(1, 300);
    end
    for (int dest = 0; dest < NUM_NODES; dest++) begin
      if (!cfg_peer_enable[dest] && cycle >= peer_back[dest]) cfg_peer_enable[dest] <= 1'b1;
    end
    if (inactive_per_mille > 0 && rand_range(1, 1000) <= inactive_per_mille) begin
      node_active <= 1'b0;
      node_back = cycle + rand_range(1, 300);
    end
    if (node_back >= 0 && cycle >= node_back) begin
      node_active <= 1'b1;
      node_back = -1;
    end
  endtask

  // ===========================================================================
  // Clocked model
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_model();
      reset_cycle = cycle;
      cell_room <= ROOM_W'(QUEUE_DEPTH);
      s_tx_valid <= '0;
      credit_in_valid <= '0;
      s_backlog_valid <= 1'b0;
    end else begin
      count_stalls();
      for (int dest = 0; dest < NUM_NODES; dest++) begin
        sent_start_prev[dest] = sent_start[dest];
        sent_start[dest] = sent_model[dest];
        backlog_start_prev[dest] = backlog_start[dest];
        backlog_start[dest] = backlog_model[dest];
      end
      check_states();
      check_pulses();
      check_events();
      police();
      check_status();
      predict_pick();
      apply_credits();
      check_ready();
      update_flows();
      update_dues();
      drive_queue();
      drive_lanes();
      drive_peer();
      drive_other();
    end
    cycle++;
  end

  // ===========================================================================
  // Configuration per test
  // ===========================================================================
  task automatic configure();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    case (test_name)
      "smoke": begin
        run_cycles   = 3000;
        active_dests = 4;
      end
      "random": begin
        resync_per_mille = 2;
        peer_toggle_per_mille = 3;
        inactive_per_mille = 1;
        overdraw_percent = 5;
        double_ack_percent = 20;
        ack_delay_max = 250;
        backlog_percent = 40;
        pop_percent = 60;
        status_ready_percent = 60;
      end
      "backpressure": begin
        pop_percent = 20;
        status_ready_percent = 30;
        send_percent = 90;
      end
      "full_rate": begin
        full_rate = 1'b1;
        grant_percent = 100;
        grant_max = 64;
        old_credit_percent = 0;
        overdraw_percent = 0;
        down_send_percent = 0;
        status_ready_percent = 100;
        warmup_cycles = 1500;
        run_cycles = 6000;
      end
      "overdraw": begin
        overdraw_percent = 40;
        grant_percent = 10;
        grant_max = 3;
        send_percent = 90;
        active_dests = 3;
      end
      "credits": begin
        grant_percent = 100;
        grant_max = 4;
        old_credit_percent = 30;
        active_dests = 2;
        ack_delay_max = 400;
        double_ack_percent = 60;
        resync_per_mille = 4;
      end
      "status": begin
        backlog_percent = 70;
        backlog_max = 40;
        status_ready_percent = 50;
      end
      "restart": begin
        resync_per_mille = 15;
        peer_toggle_per_mille = 10;
        inactive_per_mille = 2;
        ack_delay_max = 300;
      end
      // The node stops being active often while STATUS messages wait for ready
      "node_drop": begin
        inactive_per_mille = 8;
        backlog_percent = 70;
        backlog_max = 40;
        status_ready_percent = 30;
        ack_delay_max = 60;
      end
      // The unit is reset while an ACK is in flight, which then meets a DOWN
      // flow and is ignored
      "stale_ack": begin
        resync_per_mille = 10;
        ack_delay_max = 20;
        reset_at = 2000;
        reset_on_ack = 1'b1;
      end
      "reset_mid": begin
        resync_per_mille = 3;
        peer_toggle_per_mille = 3;
        reset_at = 2900;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    void'($value$plusargs("QUIET=%d", cfg_quiet_time));
    void'($value$plusargs("REFRESH=%d", cfg_refresh_period));
    void'($value$plusargs("STEP=%d", cfg_status_step));
    void'($value$plusargs("DESTS=%d", active_dests));
    void'($value$plusargs("OVERDRAW=%d", overdraw_percent));
    void'($value$plusargs("GRANT_PERCENT=%d", grant_percent));
    void'($value$plusargs("GRANT_MAX=%d", grant_max));
    void'($value$plusargs("RESET=%d", reset_at));
    if ($test$plusargs("RESET_ACTIVE")) reset_active = 1'b1;
    if (active_dests > NUM_NODES) active_dests = NUM_NODES;
    status_bound = 16 + 4 * NUM_NODES * 100 / (status_ready_percent > 0 ? status_ready_percent : 1);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    configure();
    $display("test %s, %0d nodes, quiet %0d, refresh %0d, step %0d", test_name, NUM_NODES,
             cfg_quiet_time, cfg_refresh_period, cfg_status_step);
    cfg_node_id = NODE_W'(rand_range(0, NUM_NODES - 1));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    node_active <= 1'b1;
    for (int step = 0; step < run_cycles; step++) begin
      @(posedge clk);
      // The block disables the node on a core reset. The unit is also reset
      // with the node left active, where every flow must still wait its
      // quiet time from the first cycle after the reset.
      if (step == reset_at && reset_on_ack && !ack_in_flight()) reset_at++;
      if (step == reset_at) begin
        rst_n <= 1'b0;
        if (!reset_active) node_active <= 1'b0;
        repeat (4) @(posedge clk);
        rst_n <= 1'b1;
        repeat (3) @(posedge clk);
        node_active <= 1'b1;
      end
    end

    // Quiet end: no new cells, flows keep their state
    send_percent = 0;
    overdraw_percent = 0;
    down_send_percent = 0;
    full_rate = 1'b0;
    grant_percent = 0;
    resync_per_mille = 0;
    peer_toggle_per_mille = 0;
    inactive_per_mille = 0;
    backlog_percent = 0;
    pop_percent = 100;
    // Long enough for a flow enabled at the very end to come up and pulse
    // its whole window
    repeat (300 + 2 * int'(cfg_quiet_time) + ack_delay_max + int'(cfg_refresh_period) + WINDOW +
            200)
    @(posedge clk);
    #1;
    for (int dest = 0; dest < NUM_NODES; dest++) begin
      if (state_of(dest) == UP && issued_model[dest] != limit_model[dest]) begin
        fail($sformatf("flow %0d still owes pulses at the end", dest));
      end
    end

    $display("cells sent %0d, NO_CREDIT %0d (%0d lane 1 splits), FLOW_DOWN %0d, pairs to one %0d",
             cells_sent, no_credit_drops, last_credit_splits, flow_down_drops, same_dest_pairs);
    $display("pulses %0d, STATUS %0d (%0d INIT), ACK %0d, RESYNC %0d, CREDIT pairs %0d", pulses,
             statuses, init_statuses, acks, resyncs, credit_pairs);
    $display("CREDITs met by a DOWN flow just after the reset %0d", down_credits);
    $display("STATUS withdrawn as the node stopped being active %0d", withdrawn_statuses);
    if (test_name == "node_drop" && withdrawn_statuses == 0) fail("no STATUS was withdrawn");
    $display("STATUS after a trigger: %0d served, at most %0d cycles besides stalls, bound %0d",
             triggers_served, trigger_worst, STATUS_DUE_BOUND);
    if (cells_sent == 0 || pulses == 0 || statuses == 0) fail("no traffic");
    if (triggers_served == 0) fail("no STATUS trigger served");
    if (test_name == "overdraw" && (no_credit_drops == 0 || last_credit_splits == 0)) begin
      fail("no lane 1 NO_CREDIT split");
    end
    if (test_name == "credits" && credit_pairs == 0) fail("no two CREDITs in one cycle");
    if (test_name == "stale_ack" && down_credits == 0)
      fail("no CREDIT met a DOWN flow after reset");
    if (test_name == "full_rate") begin
      $display("full rate: both lanes ready %0d and taken %0d of %0d cycles", measure_both_ready,
               measure_both_taken, measure_cycles);
      if (measure_both_ready != measure_cycles) fail("a lane was not ready at full rate");
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #1;
    wait (cycle >= 200000);
    $fatal(1, "watchdog: test ran past 200000 cycles");
  end

endmodule
