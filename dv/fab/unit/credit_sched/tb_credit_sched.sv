// =============================================================================
// tb_credit_sched.sv : unit testbench for the fabric credit scheduler
// =============================================================================
`include "ick_fab_defs.vh"

module tb_credit_sched;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  parameter int NUM_NODES = 32;
  parameter int WINDOW = 256;

  localparam int NUM_LINKS = 4;
  localparam int DATA_W = 32;
  localparam int NODE_W = $clog2(NUM_NODES);
  localparam int LANES = `ICK_FAB_LANES;
  localparam int COUNT_W = `ICK_FAB_COUNT_W;
  localparam int QUANTUM_W = `ICK_FAB_QUANTUM_W;
  localparam int WEIGHT_W = `ICK_FAB_WEIGHT_W;
  localparam int RATE_W = `ICK_FAB_RATE_W;
  localparam int DEPTH_W = `ICK_FAB_DEPTH_W;
  localparam int TIME_W = `ICK_FAB_TIME_W;
  localparam int DROP_W = `ICK_FAB_DROP_W;

  localparam int PEER_DOWN = 0;
  localparam int PEER_INIT = 1;
  localparam int PEER_WAIT = 2;
  localparam int PEER_UP = 3;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic                          node_active = 1'b0;
  logic [         NUM_NODES-1:0] cfg_peer_enable = '0;
  logic [         QUANTUM_W-1:0] cfg_quantum = 8'd4;
  logic [NUM_NODES*WEIGHT_W-1:0] cfg_weight = '0;
  logic [            RATE_W-1:0] cfg_rate = 10'd256;
  logic [           DEPTH_W-1:0] cfg_bucket_depth = 16'd16;
  logic [            TIME_W-1:0] cfg_refresh_period = 16'd256;
  logic                          status_in_valid = 1'b0;
  logic [            NODE_W-1:0] status_in_src = '0;
  logic [           COUNT_W-1:0] status_in_number = '0;
  logic [           COUNT_W-1:0] status_in_sent = '0;
  logic [           COUNT_W-1:0] status_in_backlog = '0;
  logic                          status_in_init = 1'b0;
  logic [             LANES-1:0] free_valid = '0;
  logic [      LANES*NODE_W-1:0] free_src = '0;
  logic                          skip_valid = 1'b0;
  logic [            NODE_W-1:0] skip_src = '0;
  logic [             LANES-1:0] drop_valid = '0;
  logic [      LANES*NODE_W-1:0] drop_src = '0;
  logic [      LANES*DROP_W-1:0] drop_cause = '0;
  logic                          flushed_valid = 1'b0;
  logic [            NODE_W-1:0] flushed_src = '0;
  logic [           COUNT_W-1:0] flushed_expected = '0;
  wire  [         NUM_NODES-1:0] rx_flow_up;
  wire                           flush_valid;
  wire  [            NODE_W-1:0] flush_src;
  wire                           sent_valid;
  wire  [            NODE_W-1:0] sent_src;
  wire  [           COUNT_W-1:0] sent_count;
  wire                           credit_msg_valid;
  logic                          credit_msg_ready = 1'b1;
  wire  [            NODE_W-1:0] credit_msg_dest;
  wire  [           COUNT_W-1:0] credit_msg_limit;
  wire  [           COUNT_W-1:0] credit_msg_base;
  wire                           credit_msg_ack;
  wire                           credit_msg_resync;
  wire                           status_down_valid;
  wire  [            NODE_W-1:0] status_down_src;

  always #5 clk = ~clk;

  ick_fab_credit_sched #(
      .NUM_NODES(NUM_NODES),
      .NUM_LINKS(NUM_LINKS),
      .WINDOW   (WINDOW),
      .DATA_W   (DATA_W)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .node_active       (node_active),
      .cfg_peer_enable   (cfg_peer_enable),
      .cfg_quantum       (cfg_quantum),
      .cfg_weight        (cfg_weight),
      .cfg_rate          (cfg_rate),
      .cfg_bucket_depth  (cfg_bucket_depth),
      .cfg_refresh_period(cfg_refresh_period),
      .status_in_valid   (status_in_valid),
      .status_in_src     (status_in_src),
      .status_in_number  (status_in_number),
      .status_in_sent    (status_in_sent),
      .status_in_backlog (status_in_backlog),
      .status_in_init    (status_in_init),
      .free_valid        (free_valid),
      .free_src          (free_src),
      .skip_valid        (skip_valid),
      .skip_src          (skip_src),
      .drop_valid        (drop_valid),
      .drop_src          (drop_src),
      .drop_cause        (drop_cause),
      .flushed_valid     (flushed_valid),
      .flushed_src       (flushed_src),
      .flushed_expected  (flushed_expected),
      .rx_flow_up        (rx_flow_up),
      .flush_valid       (flush_valid),
      .flush_src         (flush_src),
      .sent_valid        (sent_valid),
      .sent_src          (sent_src),
      .sent_count        (sent_count),
      .credit_msg_valid  (credit_msg_valid),
      .credit_msg_ready  (credit_msg_ready),
      .credit_msg_dest   (credit_msg_dest),
      .credit_msg_limit  (credit_msg_limit),
      .credit_msg_base   (credit_msg_base),
      .credit_msg_ack    (credit_msg_ack),
      .credit_msg_resync (credit_msg_resync),
      .status_down_valid (status_down_valid),
      .status_down_src   (status_down_src)
  );

  // ===========================================================================
  // Test knobs
  // ===========================================================================
  string test_name;
  int    errors = 0;
  int    cycle = 0;
  int    watchdog_cycles = 400000;
  int    active_sources = 4;
  int    quantum = 4;
  int    weights[NUM_NODES];
  int    rate = 256;
  int    depth = 16;
  int    refresh = 256;
  int    peer_quiet = 20;
  int    delay_min = 20;
  int    delay_max = 80;
  int    status_every = 16;
  int    consumer_percent = 100;
  int    ready_percent = 100;
  int    loss_percent = 0;
  int    noise_percent = 0;
  bit    infinite_backlog = 1'b1;
  int    backlog_level = 2000;
  int    arrival_percent = 0;

  function automatic int rand_range(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit newer(logic [15:0] a, logic [15:0] b);
    logic [15:0] difference;
    difference = a - b;
    return (difference != 16'd0) && (difference <= 16'h8000);
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // ===========================================================================
  // Reference model of the receiver side
  // ===========================================================================
  // Follows the flow state and counts from the inputs that the testbench
  // drives, one step per cycle at the falling edge, after the DUT's rising
  // edge has taken the same inputs.
  bit            m_up                 [NUM_NODES];
  bit            m_up_before          [NUM_NODES];
  logic   [15:0] m_freed              [NUM_NODES];
  logic   [15:0] m_last_number        [NUM_NODES];
  logic   [15:0] m_rep_sent           [NUM_NODES];
  logic   [15:0] m_rep_backlog        [NUM_NODES];
  logic   [15:0] m_high               [NUM_NODES];
  bit            m_high_valid         [NUM_NODES];
  logic   [15:0] m_limit              [NUM_NODES];
  bit            m_flush_pending      [NUM_NODES];
  bit            m_ack_owed           [NUM_NODES];
  bit            m_restart            [NUM_NODES];
  bit            m_restart_before     [NUM_NODES];
  int            m_ack_since          [NUM_NODES];
  bit            m_resync_owed        [NUM_NODES];
  int            m_resync_since       [NUM_NODES];
  int            m_last_resync        [NUM_NODES];
  int            m_last_credit        [NUM_NODES];
  int            m_up_since           [NUM_NODES];
  int            m_last_same          [NUM_NODES];
  int            m_count_credits      [NUM_NODES];
  bit            report_taken = 1'b0;
  int            report_taken_src = 0;
  bit            report_found = 1'b0;
  int            report_found_src = 0;
  longint        m_granted_total      [NUM_NODES];

  // Inputs as driven for the coming edge and as taken at the last two edges
  typedef struct {
    bit          valid;
    int          src;
    logic [15:0] number;
    logic [15:0] sent;
    logic [15:0] backlog;
    bit          init;
  } status_t;

  status_t                    status_drive;
  status_t                    status_taken;
  status_t                    status_stage;
  bit                         reset_taken = 1'b1;
  bit                         active_taken = 1'b0;
  logic    [   NUM_NODES-1:0] peer_taken = '0;
  bit                         active_sampled = 1'b0;
  logic    [       LANES-1:0] free_sampled = '0;
  logic    [LANES*NODE_W-1:0] free_src_sampled = '0;
  bit                         skip_sampled = 1'b0;
  int                         skip_src_sampled = 0;
  logic    [   NUM_NODES-1:0] peer_sampled = '0;
  logic    [       LANES-1:0] free_taken = '0;
  logic    [LANES*NODE_W-1:0] free_src_taken = '0;
  bit                         skip_taken = 1'b0;
  int                         skip_src_taken = 0;
  logic    [       LANES-1:0] drop_taken = '0;
  logic    [LANES*NODE_W-1:0] drop_src_taken = '0;
  logic    [LANES*DROP_W-1:0] drop_cause_taken = '0;
  bit                         flushed_taken = 1'b0;
  int                         flushed_src_taken = 0;
  logic    [            15:0] flushed_expected_taken;
  logic    [            15:0] ack_limit;
  logic    [            15:0] ack_base;
  bit                         message_was_valid = 1'b0;
  bit                         message_taken = 1'b0;
  logic    [            15:0] held_limit;
  logic    [            15:0] held_base;
  int                         held_dest;
  bit                         held_ack;
  bit                         held_resync;

  // Expected port events
  int                         expected_flush;
  int                         expected_sent_src;
  logic    [            15:0] expected_sent_count;
  int                         expected_status_down;

  // Rate bookkeeping
  longint                     granted_total = 0;
  longint                     granted_history          [$];
  int                         rate_start = -1;
  int                         count_ack = 0;
  int                         count_resync = 0;
  int                         count_credit = 0;
  int                         count_flush = 0;
  int                         count_status_down = 0;
  int                         count_withdrawn = 0;

  task automatic model_reset();
    for (int s = 0; s < NUM_NODES; s++) begin
      m_up[s] = 1'b0;
      m_freed[s] = '0;
      m_last_number[s] = '0;
      m_rep_sent[s] = '0;
      m_rep_backlog[s] = '0;
      m_high[s] = '0;
      m_high_valid[s] = 1'b0;
      m_limit[s] = '0;
      m_flush_pending[s] = 1'b0;
      m_ack_owed[s] = 1'b0;
      m_restart[s] = 1'b0;
      m_resync_owed[s] = 1'b0;
      m_last_resync[s] = -1000000;
      m_last_credit[s] = cycle;
      m_up_since[s] = cycle;
      m_last_same[s] = -1000000;
    end
    status_taken.valid = 1'b0;
    status_stage.valid = 1'b0;
    report_taken = 1'b0;
    report_found = 1'b0;
  endtask

  function automatic int lowest_flush();
    for (int s = 0; s < NUM_NODES; s++) if (m_flush_pending[s]) return s;
    return -1;
  endfunction

  // The highest sent plus backlog that the receiver has taken bounds LIMIT
  task automatic raise_high(int s, logic [15:0] value);
    if (!m_high_valid[s] || newer(value, m_high[s])) m_high[s] = value;
    m_high_valid[s] = 1'b1;
  endtask

  task automatic check_limit(int s, logic [15:0] limit, string kind);
    if (newer(m_limit[s], limit))
      fail($sformatf("%s to %0d: LIMIT %0d older than %0d", kind, s, limit, m_limit[s]));
    if (limit != m_limit[s] && (!m_high_valid[s] || newer(limit, m_high[s])))
      fail($sformatf("%s to %0d: LIMIT %0d above sent plus backlog %0d", kind, s, limit, m_high[s]
           ));
    if (16'(limit - m_freed[s]) > WINDOW && newer(limit, m_freed[s]))
      fail($sformatf(
           "%s to %0d: LIMIT %0d beyond the window of FREED %0d", kind, s, limit, m_freed[s]));
    if (newer(limit, m_limit[s])) begin
      m_granted_total[s] += 16'(limit - m_limit[s]);
      granted_total += 16'(limit - m_limit[s]);
      m_limit[s] = limit;
    end
  endtask

  // ---------------------------------------------------------------------------
  // CREDIT chosen at the last edge, checked against the state before it
  // ---------------------------------------------------------------------------
  task automatic model_message();
    int s;
    bit fresh;
    fresh = credit_msg_valid && (!message_was_valid || message_taken);
    // The node leaving the active state at the last edge withdraws a CREDIT
    // not taken there, and none is chosen at an edge where it is not active
    if (!active_sampled && credit_msg_valid) fail("CREDIT held while the node is not active");
    if (message_was_valid && !message_taken) begin
      if (!credit_msg_valid && !active_sampled) count_withdrawn++;
      else if (!credit_msg_valid) fail("credit_msg_valid fell without a handshake");
      else if (credit_msg_dest != held_dest || credit_msg_limit != held_limit ||
               credit_msg_base != held_base || credit_msg_ack != held_ack ||
               credit_msg_resync != held_resync)
        fail("CREDIT fields changed while waiting for ready");
    end
    if (!fresh) return;
    s = int'(credit_msg_dest);
    held_dest = s;
    held_limit = credit_msg_limit;
    held_base = credit_msg_base;
    held_ack = credit_msg_ack;
    held_resync = credit_msg_resync;
    if (!active_taken) fail("CREDIT chosen while the node is not active");
    if (credit_msg_ack && credit_msg_resync) fail("CREDIT with both ACK and RESYNC");
    if (credit_msg_ack) begin
      count_ack++;
      if (!m_ack_owed[s]) fail($sformatf("ACK to %0d without an INIT", s));
      if (credit_msg_base != m_freed[s])
        fail($sformatf("ACK to %0d: BASE %0d, FREED is %0d", s, credit_msg_base, m_freed[s]));
      check_limit(s, credit_msg_limit, "ACK");
      ack_limit = credit_msg_limit;
      ack_base = credit_msg_base;
      m_ack_owed[s] = 1'b0;
      m_last_credit[s] = cycle;
    end else if (credit_msg_resync) begin
      count_resync++;
      if (!m_resync_owed[s]) fail($sformatf("RESYNC to %0d without a flow-down drop", s));
      if (m_up[s]) fail($sformatf("RESYNC to %0d while its flow is UP", s));
      if (cycle - m_last_resync[s] <= refresh)
        fail($sformatf("RESYNC to %0d only %0d cycles after the last", s, cycle - m_last_resync[s]
             ));
      if (credit_msg_base != 16'd0) fail("RESYNC with a BASE");
      check_limit(s, credit_msg_limit, "RESYNC");
      m_resync_owed[s] = 1'b0;
      m_last_resync[s] = cycle;
    end else begin
      count_credit++;
      m_count_credits[s]++;
      if (!m_up[s]) fail($sformatf("count CREDIT to %0d while its flow is DOWN", s));

      // Only the refresh sends a count CREDIT without a new LIMIT
      if (credit_msg_limit == m_limit[s]) begin
        if (cycle - m_last_same[s] < refresh / 2)
          fail($sformatf(
               "CREDIT to %0d repeats LIMIT %0d %0d cycles after the last repeat",
               s,
               credit_msg_limit,
               cycle - m_last_same[s]
               ));
        m_last_same[s] = cycle;
      end
      if (credit_msg_base != 16'd0) fail("count CREDIT with a BASE");
      check_limit(s, credit_msg_limit, "CREDIT");
      m_last_credit[s] = cycle;
    end
  endtask

  // ---------------------------------------------------------------------------
  // STATUS, configuration, drops and frees taken at the last edge
  // ---------------------------------------------------------------------------
  task automatic model_step();
    int          s;
    int          init_source;
    int          flush_choice;
    logic [15:0] count;

    expected_flush = -1;
    expected_sent_src = -1;
    expected_status_down = -1;
    flush_choice = lowest_flush();
    for (s = 0; s < NUM_NODES; s++) begin
      m_up_before[s] = m_up[s];
      m_restart_before[s] = m_restart[s];
    end

    init_source = -1;
    if (status_stage.valid) begin
      s = status_stage.src;
      if (status_stage.init && peer_taken[s] && active_taken) begin
        init_source = s;
        expected_flush = s;
        expected_sent_src = s;
        expected_sent_count = m_freed[s];
        m_flush_pending[s] = 1'b0;
        m_last_number[s] = status_stage.number;
        m_rep_sent[s] = m_freed[s];
        m_rep_backlog[s] = status_stage.backlog;
        raise_high(s, 16'(m_freed[s] + status_stage.backlog));
        if (!m_up[s]) m_up_since[s] = cycle;
        m_up[s] = 1'b1;
        if (!m_ack_owed[s] && !m_restart[s]) m_ack_since[s] = cycle;
        m_ack_owed[s] = 1'b0;
        m_restart[s] = 1'b1;
        m_resync_owed[s] = 1'b0;
      end else if (!status_stage.init && m_up[s]) begin
        if (newer(status_stage.number, m_last_number[s])) begin
          expected_sent_src = s;
          expected_sent_count = status_stage.sent;
          m_last_number[s] = status_stage.number;
          m_rep_sent[s] = status_stage.sent;
          m_rep_backlog[s] = status_stage.backlog;
          raise_high(s, 16'(status_stage.sent + status_stage.backlog));
        end
      end else if (!status_stage.init) begin
        expected_status_down = s;
        if (active_taken) begin
          if (!m_resync_owed[s]) m_resync_since[s] = cycle;
          m_resync_owed[s] = 1'b1;
        end
      end
    end
    if (expected_flush < 0 && flush_choice >= 0) begin
      expected_flush = flush_choice;
      m_flush_pending[flush_choice] = 1'b0;
    end

    // Peer disable and node inactive
    for (s = 0; s < NUM_NODES; s++) begin
      if (m_up_before[s] && (!peer_taken[s] || !active_taken)) begin
        m_up[s] = 1'b0;
        m_flush_pending[s] = 1'b1;
        m_ack_owed[s] = 1'b0;
        m_restart[s] = 1'b0;
      end
      if (!active_taken) m_resync_owed[s] = 1'b0;
    end

    // Drops of DATA cells
    for (int lane = 0; lane < LANES; lane++) begin
      if (drop_taken[lane] &&
          drop_cause_taken[lane*DROP_W+:DROP_W] == `ICK_FAB_DROP_FLOW_DOWN) begin
        s = int'(drop_src_taken[lane*NODE_W+:NODE_W]);
        if (active_taken && !m_up[s]) begin
          if (!m_resync_owed[s]) m_resync_since[s] = cycle;
          m_resync_owed[s] = 1'b1;
        end
      end
    end

    // Frees
    for (int lane = 0; lane < LANES; lane++) begin
      if (free_taken[lane]) begin
        s = int'(free_src_taken[lane*NODE_W+:NODE_W]);
        m_freed[s] = m_freed[s] + 1'b1;
      end
    end
    if (skip_taken) begin
      s = skip_src_taken;
      m_freed[s] = m_freed[s] + 1'b1;
    end

    // A restart is done two cycles after its flush is reported: FREED is the
    // head and the ACK is owed. A report taken with or before an INIT of its
    // source ends no restart.
    if (report_found && m_restart_before[report_found_src] && init_source != report_found_src &&
        m_up[report_found_src]) begin
      m_ack_owed[report_found_src] = 1'b1;
      m_restart[report_found_src]  = 1'b0;
    end
    report_found = report_taken && m_restart_before[report_taken_src] &&
        init_source != report_taken_src;
    report_found_src = report_taken_src;
    report_taken = flushed_taken;
    report_taken_src = flushed_src_taken;
    if (flushed_taken) begin
      s = flushed_src_taken;
      raise_high(s, 16'(flushed_expected_taken + m_rep_backlog[s]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Port events of this cycle
  // ---------------------------------------------------------------------------
  task automatic model_compare();
    for (int s = 0; s < NUM_NODES; s++) begin
      if (rx_flow_up[s] !== m_up[s])
        fail($sformatf("rx_flow_up[%0d] is %b, model %b", s, rx_flow_up[s], m_up[s]));
    end
    if (flush_valid !== (expected_flush >= 0))
      fail($sformatf("flush_valid %b, expected flush of %0d", flush_valid, expected_flush));
    else if (flush_valid && flush_src != expected_flush)
      fail($sformatf("flush of %0d, expected %0d", flush_src, expected_flush));
    if (flush_valid) count_flush++;
    if (sent_valid !== (expected_sent_src >= 0))
      fail($sformatf("sent_valid %b, expected for source %0d", sent_valid, expected_sent_src));
    else if (sent_valid && (sent_src != expected_sent_src || sent_count != expected_sent_count))
      fail($sformatf(
           "sent_* %0d:%0d, expected %0d:%0d",
           sent_src,
           sent_count,
           expected_sent_src,
           expected_sent_count
           ));
    if (status_down_valid !== (expected_status_down >= 0))
      fail($sformatf(
           "status_down_valid %b, expected for %0d", status_down_valid, expected_status_down));
    else if (status_down_valid && status_down_src != expected_status_down)
      fail($sformatf("status_down of %0d, expected %0d", status_down_src, expected_status_down));
    if (status_down_valid) count_status_down++;
  endtask

  // ---------------------------------------------------------------------------
  // Deadlines and the rate bound
  // ---------------------------------------------------------------------------
  int ack_deadline;
  int refresh_deadline;
  int resync_deadline;
  bit refresh_check = 1'b1;
  bit interval_check = 1'b0;
  bit rate_fixed = 1'b1;

  task automatic model_deadlines();
    longint bound;
    int     rate_used;
    ack_deadline = 4 * NUM_NODES + 16;
    refresh_deadline = refresh + NUM_NODES + 16;
    resync_deadline = 2 * refresh + 2 * NUM_NODES + 16;
    if (ready_percent < 100) begin
      ack_deadline *= 8;
      refresh_deadline += 8 * NUM_NODES;
      resync_deadline += 8 * NUM_NODES;
    end
    for (int s = 0; s < NUM_NODES; s++) begin
      if ((m_ack_owed[s] || m_restart[s]) && cycle - m_ack_since[s] > ack_deadline) begin
        fail($sformatf("no ACK to %0d for %0d cycles after its INIT", s, cycle - m_ack_since[s]));
        m_ack_since[s] = cycle;
      end
      if (m_resync_owed[s] && cycle - m_resync_since[s] > resync_deadline) begin
        fail($sformatf(
             "no RESYNC to %0d for %0d cycles after its drop", s, cycle - m_resync_since[s]));
        m_resync_since[s] = cycle;
      end
      if (refresh_check && m_up[s] && cycle - m_up_since[s] > refresh_deadline &&
          cycle - m_last_credit[s] > refresh_deadline) begin
        fail($sformatf("no CREDIT to UP source %0d for %0d cycles", s, cycle - m_last_credit[s]));
        m_last_credit[s] = cycle;
      end
    end

    // Cells granted over any interval are bounded by rate and depth. The
    // CREDITs show a grant late, so the bound allows the grants of every
    // source still waiting for its CREDIT.
    if (rate_start >= 0 && rate_fixed) begin
      rate_used = rate > 512 ? 512 : rate;
      granted_history.push_back(granted_total);
      bound = (longint'(rate_used) * (cycle - rate_start) + 255) / 256 + 1;
      if (granted_total > bound)
        fail($sformatf(
             "%0d cells granted in %0d cycles from an empty bucket at rate %0d",
             granted_total,
             cycle - rate_start,
             rate_used
             ));
      for (int span = 64; interval_check && span <= granted_history.size() - 1; span *= 2) begin
        longint cells;
        cells = granted_total - granted_history[granted_history.size()-1-span];
        bound = (longint'(rate_used) * span + 255) / 256 + depth +
            2 * active_sources * (quantum < 4 ? 4 : quantum);
        if (cells > bound)
          fail($sformatf("%0d cells granted in %0d cycles, bound %0d", cells, span, bound));
      end
      if (granted_history.size() > 20000) void'(granted_history.pop_front());
    end
  endtask

  // ===========================================================================
  // Environment: the peers, the fabric and the reorder unit
  // ===========================================================================
  int          p_state       [NUM_NODES];
  int          p_timer       [NUM_NODES];
  int          p_status_timer[NUM_NODES];
  logic [15:0] p_limit       [NUM_NODES];
  logic [15:0] p_sent        [NUM_NODES];
  logic [15:0] p_number      [NUM_NODES];
  int          p_backlog     [NUM_NODES];
  int          p_epoch       [NUM_NODES];
  bit          p_enabled     [NUM_NODES];
  bit          p_silent      [NUM_NODES];

  typedef struct {
    int          due;
    int          src;
    logic [15:0] limit;
    logic [15:0] base;
    bit          ack;
    bit          resync;
  } credit_t;

  typedef struct {
    int          due;
    int          src;
    int          epoch;
    logic [15:0] seq;
  } cell_t;

  typedef struct {
    int      due;
    status_t status;
  } status_msg_t;

  credit_t            credits_flying    [        $];
  cell_t              cells_flying      [        $];
  status_msg_t        status_flying     [        $];
  status_t            status_directed   [        $];
  int                 drops_waiting     [        $];
  int                 flushes_waiting   [        $];
  int                 flushes_due       [        $];

  logic        [15:0] r_expected        [NUM_NODES];
  bit                 r_stored          [NUM_NODES] [int];
  bit                 r_lost            [NUM_NODES] [int];
  int                 r_head_since      [NUM_NODES];
  int                 r_pointer = 0;
  bit                 hold_frees = 1'b0;
  bit                 hold_source       [NUM_NODES];
  bit                 traffic = 1'b1;

  task automatic env_reset();
    for (int s = 0; s < NUM_NODES; s++) begin
      p_state[s] = PEER_DOWN;
      p_timer[s] = peer_quiet + s;
      p_status_timer[s] = s % status_every;
      p_limit[s] = '0;
      p_sent[s] = '0;
      p_number[s] = '0;
      p_epoch[s]++;
      r_expected[s] = '0;
      r_stored[s].delete();
      r_lost[s].delete();
      r_head_since[s] = cycle;
    end
    credits_flying.delete();
    cells_flying.delete();
    status_flying.delete();
    drops_waiting.delete();
    flushes_waiting.delete();
    flushes_due.delete();
  endtask

  task automatic send_status(int s, bit init);
    status_msg_t message;
    p_number[s] = p_number[s] + 1'b1;
    message.due = cycle + rand_range(delay_min, delay_max);
    message.status.valid = 1'b1;
    message.status.src = s;
    message.status.number = p_number[s];
    message.status.sent = p_sent[s];
    message.status.backlog = 16'(p_backlog[s]);
    message.status.init = init;
    status_flying.push_back(message);
  endtask

  // A peer is the sender side of one flow, as the specification's section 6.1
  task automatic env_peers();
    for (int index = credits_flying.size() - 1; index >= 0; index--) begin
      credit_t message;
      int      s;
      if (credits_flying[index].due > cycle) continue;
      message = credits_flying[index];
      credits_flying.delete(index);
      s = message.src;
      if (message.ack && (p_state[s] == PEER_INIT || p_state[s] == PEER_WAIT)) begin
        if (p_state[s] == PEER_INIT) p_timer[s] = peer_quiet;
        p_state[s] = PEER_WAIT;
        p_sent[s]  = message.base;
        p_limit[s] = message.limit;
      end else if (message.resync) begin
        if (p_state[s] == PEER_UP) begin
          p_state[s] = PEER_DOWN;
          p_timer[s] = peer_quiet;
        end
      end else if ((p_state[s] == PEER_WAIT || p_state[s] == PEER_UP) && newer(
              message.limit, p_limit[s]
          )) begin
        p_limit[s] = message.limit;
      end
    end

    // The peers take turns first, so that the STATUS throttle below is fair
    for (int step = 0; step < NUM_NODES; step++) begin
      int s;
      s = (step + cycle) % NUM_NODES;
      if (p_silent[s]) continue;
      case (p_state[s])
        PEER_DOWN: begin
          if (p_timer[s] > 0) p_timer[s]--;
          else if (p_enabled[s]) begin
            p_state[s] = PEER_INIT;
            p_timer[s] = refresh;
            p_epoch[s]++;
            send_status(s, 1'b1);
          end
        end
        PEER_INIT: begin
          if (p_timer[s] > 0) p_timer[s]--;
          else begin
            p_timer[s] = refresh;
            send_status(s, 1'b1);
          end
        end
        PEER_WAIT: begin
          if (p_timer[s] > 0) p_timer[s]--;
          else p_state[s] = PEER_UP;
        end
        default: begin
          if (traffic && newer(p_limit[s], p_sent[s]) && p_backlog[s] > 0) begin
            cell_t flying;
            flying.due   = cycle + rand_range(delay_min, delay_max);
            flying.src   = s;
            flying.epoch = p_epoch[s];
            flying.seq   = p_sent[s];
            if (rand_range(1, 1000) <= loss_percent * 10) r_lost[s][int'(p_sent[s])] = 1'b1;
            else cells_flying.push_back(flying);
            p_sent[s] = p_sent[s] + 1'b1;
            if (!infinite_backlog) p_backlog[s]--;
          end
        end
      endcase
      if (!infinite_backlog && rand_range(1, 100) <= arrival_percent) p_backlog[s]++;
      if (p_state[s] == PEER_WAIT || p_state[s] == PEER_UP) begin
        // Link receive passes one STATUS per cycle, so a peer waits while
        // the STATUS in flight would fill that
        if (p_status_timer[s] > 0) p_status_timer[s]--;
        else if (status_flying.size() < delay_min + 2) begin
          p_status_timer[s] = status_every;
          send_status(s, 1'b0);
        end
      end
    end
  endtask

  // The reorder unit stores arrivals of UP flows, drops the others and
  // releases the heads in order
  task automatic env_reorder();
    int lane;
    for (int index = cells_flying.size() - 1; index >= 0; index--) begin
      cell_t flying;
      if (cells_flying[index].due > cycle) continue;
      flying = cells_flying[index];
      cells_flying.delete(index);
      if (flying.epoch != p_epoch[flying.src]) continue;
      if (!rx_flow_up[flying.src]) drops_waiting.push_back(flying.src);
      else if (16'(flying.seq - r_expected[flying.src]) < WINDOW)
        r_stored[flying.src][int'(flying.seq)] = 1'b1;
      else
        fail($sformatf(
             "cell %0d of source %0d outside the window at %0d",
             flying.seq,
             flying.src,
             r_expected[flying.src]
             ));
    end

    if (hold_frees) return;
    free_valid = '0;
    skip_valid = 1'b0;
    lane = 0;
    for (int step = 0; step < NUM_NODES && lane < LANES; step++) begin
      int s;
      s = (r_pointer + step) % NUM_NODES;
      while (!hold_source[s] && lane < LANES && r_stored[s].exists(
          int'(r_expected[s])
      ) && rand_range(
          1, 100
      ) <= consumer_percent) begin
        r_stored[s].delete(int'(r_expected[s]));
        free_valid[lane] = 1'b1;
        free_src[lane*NODE_W+:NODE_W] = NODE_W'(s);
        r_expected[s] = r_expected[s] + 1'b1;
        r_head_since[s] = cycle;
        lane++;
      end
    end
    r_pointer = (r_pointer + 1) % NUM_NODES;
    for (int s = 0; s < NUM_NODES; s++) begin
      if (r_lost[s].exists(int'(r_expected[s])) && cycle - r_head_since[s] > 40) begin
        r_lost[s].delete(int'(r_expected[s]));
        skip_valid = 1'b1;
        skip_src = NODE_W'(s);
        r_expected[s] = r_expected[s] + 1'b1;
        r_head_since[s] = cycle;
        break;
      end
    end
  endtask

  task automatic env_drops();
    drop_valid = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (drops_waiting.size() != 0) begin
        drop_valid[lane] = 1'b1;
        drop_src[lane*NODE_W+:NODE_W] = NODE_W'(drops_waiting.pop_front());
        drop_cause[lane*DROP_W+:DROP_W] = `ICK_FAB_DROP_FLOW_DOWN;
      end else if (rand_range(1, 100) <= noise_percent) begin
        drop_valid[lane] = 1'b1;
        drop_src[lane*NODE_W+:NODE_W] = NODE_W'(rand_range(0, NUM_NODES - 1));
        drop_cause[lane*DROP_W+:DROP_W] = DROP_W'(rand_range(0, 2));
      end
    end
  endtask

  // The reorder unit reports each flush, with its head, a few cycles later
  task automatic env_flushed();
    flushed_valid = 1'b0;
    if (flushes_waiting.size() != 0 && flushes_due[0] <= cycle) begin
      flushed_valid = 1'b1;
      flushed_src   = NODE_W'(flushes_waiting.pop_front());
      void'(flushes_due.pop_front());
      flushed_expected = r_expected[flushed_src];
    end
  endtask

  task automatic env_status();
    int choice;
    status_drive.valid = 1'b0;
    if (status_directed.size() != 0) begin
      status_drive = status_directed.pop_front();
    end else begin
      choice = -1;
      for (int index = 0; index < status_flying.size(); index++) begin
        if (status_flying[index].due <= cycle &&
            (choice < 0 || status_flying[index].due < status_flying[choice].due))
          choice = index;
      end
      if (choice >= 0) begin
        status_drive = status_flying[choice].status;
        status_flying.delete(choice);
      end
    end
    status_in_valid = status_drive.valid;
    status_in_src = NODE_W'(status_drive.src);
    status_in_number = status_drive.number;
    status_in_sent = status_drive.sent;
    status_in_backlog = status_drive.backlog;
    status_in_init = status_drive.init;
  endtask

  // ===========================================================================
  // Cycle loop
  // ===========================================================================
  task automatic apply_config();
    cfg_quantum = QUANTUM_W'(quantum);
    cfg_rate = RATE_W'(rate);
    cfg_bucket_depth = DEPTH_W'(depth);
    cfg_refresh_period = TIME_W'(refresh);
    for (int s = 0; s < NUM_NODES; s++) cfg_weight[s*WEIGHT_W+:WEIGHT_W] = WEIGHT_W'(weights[s]);
  endtask

  // Inputs as the DUT takes them at the rising edge
  always @(posedge clk) begin
    status_stage = status_taken;
    status_taken.valid = status_in_valid && rst_n;
    status_taken.src = int'(status_in_src);
    status_taken.number = status_in_number;
    status_taken.sent = status_in_sent;
    status_taken.backlog = status_in_backlog;
    status_taken.init = status_in_init;
    reset_taken = !rst_n;
    // The unit registers the peer enables and the node state on entry
    active_taken = active_sampled;
    peer_taken = peer_sampled;
    active_sampled = node_active && rst_n;
    peer_sampled = rst_n ? cfg_peer_enable : '0;
    free_taken = free_sampled;
    free_src_taken = free_src_sampled;
    skip_taken = skip_sampled;
    skip_src_taken = skip_src_sampled;
    free_sampled = rst_n ? free_valid : '0;
    free_src_sampled = free_src;
    skip_sampled = rst_n && skip_valid;
    skip_src_sampled = int'(skip_src);
    drop_taken = drop_valid;
    drop_src_taken = drop_src;
    drop_cause_taken = drop_cause;
    flushed_taken = flushed_valid;
    flushed_src_taken = int'(flushed_src);
    flushed_expected_taken = flushed_expected;
  end

  always @(negedge clk) begin
    cycle++;
    if (!reset_taken) begin
      model_message();
      model_step();
      model_compare();
      model_deadlines();
      if (flush_valid) begin
        r_stored[flush_src].delete();
        r_lost[flush_src].delete();
        flushes_waiting.push_back(int'(flush_src));
        flushes_due.push_back(cycle + rand_range(1, 4));
      end
    end else begin
      model_reset();
      if (credit_msg_valid || flush_valid || sent_valid || status_down_valid || rx_flow_up != '0)
        fail("outputs active in reset");
    end

    env_peers();
    env_reorder();
    env_drops();
    env_flushed();
    env_status();

    // The CREDIT handshake is at the next edge, with the ready driven now
    credit_msg_ready = rand_range(1, 100) <= ready_percent;
    message_was_valid = credit_msg_valid;
    message_taken = credit_msg_valid && credit_msg_ready;
    if (message_taken) begin
      credit_t message;
      message.due = cycle + 1 + rand_range(delay_min, delay_max);
      message.src = int'(credit_msg_dest);
      message.limit = credit_msg_limit;
      message.base = credit_msg_base;
      message.ack = credit_msg_ack;
      message.resync = credit_msg_resync;
      credits_flying.push_back(message);
    end
  end

  task automatic run(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic start_sources(int count);
    for (int s = 0; s < count; s++) begin
      cfg_peer_enable[s] = 1'b1;
      p_enabled[s] = 1'b1;
    end
  endtask

  task automatic wait_up(int s, int limit_cycles);
    int waited;
    waited = 0;
    while (!rx_flow_up[s] && waited < limit_cycles) begin
      @(negedge clk);
      waited++;
    end
    if (!rx_flow_up[s]) fail($sformatf("source %0d never came UP", s));
  endtask

  task automatic directed_status(int s, logic [15:0] number, logic [15:0] sent,
                                 logic [15:0] backlog, bit init);
    status_t status;
    status.valid = 1'b1;
    status.src = s;
    status.number = number;
    status.sent = sent;
    status.backlog = backlog;
    status.init = init;
    status_directed.push_back(status);
  endtask

  function automatic longint source_granted(int s);
    return m_granted_total[s];
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_smoke();
    start_sources(active_sources);
    run(3000);
    cfg_peer_enable[1] = 1'b0;
    run(600);
    cfg_peer_enable[1] = 1'b1;
    run(1500);
    node_active = 1'b0;
    run(30);
    node_active = 1'b1;
    run(3000);
    for (int s = 0; s < active_sources; s++) begin
      if (source_granted(s) == 0) fail($sformatf("source %0d was never granted", s));
      if (!rx_flow_up[s]) fail($sformatf("source %0d not UP at the end", s));
    end
  endtask

  // Restart with counts continued and the ACK values
  task automatic test_init_restart();
    logic   [15:0] limit_before;
    int            acks;
    longint        granted_before;
    active_sources = 1;
    start_sources(1);
    run(3000);
    if (source_granted(0) < 1000) fail("source 0 was granted too little before the restart");

    // The peer restarts: its traffic stops, the window drains, then INIT
    infinite_backlog = 1'b0;
    p_backlog[0] = 0;
    run(600);
    limit_before = m_limit[0];
    if (m_freed[0] != p_sent[0])
      fail($sformatf("drained flow: FREED %0d, peer sent %0d", m_freed[0], p_sent[0]));
    p_state[0] = PEER_DOWN;
    p_timer[0] = peer_quiet;
    acks = count_ack;
    while (count_ack == acks) @(negedge clk);
    if (ack_limit != limit_before || ack_base != p_sent[0])
      fail($sformatf(
           "ACK after the restart: LIMIT %0d BASE %0d, expected %0d %0d",
           ack_limit,
           ack_base,
           limit_before,
           p_sent[0]
           ));

    // The flow continues from the kept counts
    granted_before = m_granted_total[0];
    p_backlog[0] = backlog_level;
    infinite_backlog = 1'b1;
    run(3000);
    if (m_granted_total[0] - granted_before < 1000) fail("too few grants after the restart");
  endtask

  // Two STATUS messages of one flow delivered out of order
  task automatic test_status_reorder();
    logic [15:0] limit_seen;
    int          started;
    cfg_peer_enable[0] = 1'b1;
    p_silent[0] = 1'b1;
    traffic = 1'b0;
    run(4);
    directed_status(0, 16'hfff0, 16'd0, 16'd0, 1'b1);
    run(200);
    if (!rx_flow_up[0]) fail("source 0 not UP after its INIT");
    if (m_limit[0] != 16'd0) fail("grant without backlog");

    // Numbers wrap through zero: 0x0005 is newer than 0xfff0
    directed_status(0, 16'h0005, 16'd0, 16'd6, 1'b0);
    directed_status(0, 16'h0004, 16'd0, 16'd0, 1'b0);
    started = cycle;
    while (m_limit[0] != 16'd6 && cycle - started < 40) @(negedge clk);
    if (m_limit[0] != 16'd6)
      fail($sformatf("LIMIT %0d after the newer STATUS, expected 6", m_limit[0]));
    run(200);
    if (m_limit[0] != 16'd6) fail("the older STATUS moved the grants");

    // An older number with more backlog is ignored
    directed_status(0, 16'hfffe, 16'd0, 16'd40, 1'b0);
    run(100);
    if (m_limit[0] != 16'd6) fail("a STATUS older than the last taken was used");
    directed_status(0, 16'h0006, 16'd6, 16'd10, 1'b0);
    run(100);
    limit_seen = m_limit[0];
    if (limit_seen != 16'd16) fail($sformatf("LIMIT %0d, expected 16", limit_seen));

    // A repeated STATUS is not newer, so the model expects no sent_* for it
    directed_status(0, 16'h0006, 16'd6, 16'd10, 1'b0);
    run(20);

    // A backlog below the credits outstanding gives a negative demand
    directed_status(0, 16'h0007, 16'd6, 16'd3, 1'b0);
    run(200);
    if (m_limit[0] != 16'd16)
      fail($sformatf("LIMIT %0d after the backlog fell, expected 16", m_limit[0]));
    directed_status(0, 16'h0008, 16'd16, 16'd5, 1'b0);
    run(100);
    if (m_limit[0] != 16'd21) fail($sformatf("LIMIT %0d, expected 21", m_limit[0]));
  endtask

  // RESYNC once per refresh period to a flow that stays DOWN
  task automatic test_resync_rate();
    int resyncs;
    int periods;
    cfg_peer_enable[2] = 1'b1;
    p_silent[2] = 1'b1;
    run(10);
    resyncs = count_resync;
    periods = 12;
    for (int step = 0; step < periods * refresh; step++) begin
      if (step % 3 == 0) directed_status(2, 16'(step), 16'd0, 16'd5, 1'b0);
      if (step % 5 == 0) drops_waiting.push_back(2);
      @(negedge clk);
    end
    run(20);
    resyncs = count_resync - resyncs;
    if (resyncs < periods / 2 || resyncs > periods)
      fail($sformatf("%0d RESYNCs in %0d refresh periods", resyncs, periods));
    if (count_status_down < periods * refresh / 3 - 4) fail("STATUS drops not reported");

    // DATA drops alone ask for a RESYNC too
    cfg_peer_enable[3] = 1'b1;
    p_silent[3] = 1'b1;
    resyncs = count_resync;
    for (int step = 0; step < 4 * refresh; step++) begin
      if (step % 7 == 0) drops_waiting.push_back(3);
      @(negedge clk);
    end
    if (count_resync - resyncs < 2) fail("DATA drops of a DOWN flow got no RESYNC");
  endtask

  // One eligible source with room for two cells
  task automatic test_one_source_room_two();
    logic [15:0] limit_seen;
    hold_frees = 1'b1;
    start_sources(1);
    wait_up(0, 2000);
    run(1500);
    if (16'(m_limit[0] - m_freed[0]) != WINDOW)
      fail($sformatf("window not filled: LIMIT %0d FREED %0d", m_limit[0], m_freed[0]));

    // Free exactly two cells, then watch that only two are granted
    for (int round = 0; round < 20; round++) begin
      limit_seen = m_limit[0];
      @(negedge clk);
      free_valid = 2'b11;
      free_src = {NODE_W'(0), NODE_W'(0)};
      r_expected[0] = r_expected[0] + 2'd2;
      r_stored[0].delete(int'(r_expected[0] - 16'd1));
      r_stored[0].delete(int'(r_expected[0] - 16'd2));
      @(negedge clk);
      free_valid = '0;
      run(40);
      if (16'(m_limit[0] - limit_seen) != 16'd2)
        fail($sformatf("room of two gave %0d cells", 16'(m_limit[0] - limit_seen)));
    end

    // One cell freed every other cycle
    for (int round = 0; round < 40; round++) begin
      @(negedge clk);
      free_valid = 2'b01;
      free_src   = '0;
      r_stored[0].delete(int'(r_expected[0]));
      r_expected[0] = r_expected[0] + 1'b1;
      @(negedge clk);
      free_valid = '0;
    end
    run(40);
    if (16'(m_limit[0] - m_freed[0]) != WINDOW) fail("room left unused");
    hold_frees = 1'b0;
    run(2000);
  endtask

  // Shares at weights 1:2:4:8 and 1.5 cells per cycle
  task automatic test_shares();
    longint start_granted[4];
    longint total;
    real    share;
    real    weight_share;
    int     weight_sum;
    start_sources(4);
    run(3000);
    for (int s = 0; s < 4; s++) start_granted[s] = m_granted_total[s];
    run(20000);
    total = 0;
    weight_sum = 0;
    for (int s = 0; s < 4; s++) begin
      total += m_granted_total[s] - start_granted[s];
      weight_sum += weights[s];
    end
    for (int s = 0; s < 4; s++) begin
      share = real'(m_granted_total[s] - start_granted[s]) / real'(total);
      weight_share = real'(weights[s]) / real'(weight_sum);
      $display("source %0d: weight %0d, %0d cells, share %.4f of %.4f", s, weights[s],
               m_granted_total[s] - start_granted[s], share, weight_share);
      if (share < weight_share * 0.98 || share > weight_share * 1.02)
        fail($sformatf("source %0d share %.4f outside 2%% of %.4f", s, share, weight_share));
    end
  endtask

  // Granted rate against the configured rate
  task automatic test_rate();
    longint start_total;
    real    measured;
    start_sources(4);
    run(3000);
    start_total = granted_total;
    run(20000);
    measured = real'(granted_total - start_total) / 20000.0;
    $display("rate %0d/256: %.4f cells per cycle", rate, measured);
    if (measured < real'(rate) / 256.0 * 0.99 || measured > real'(rate) / 256.0 * 1.01)
      fail($sformatf("rate %.4f outside 1%% of %.4f", measured, real'(rate) / 256.0));
  endtask

  // Peer disable, several at once, then node inactive
  task automatic test_peer_disable();
    active_sources = 6;
    start_sources(6);
    run(3000);
    cfg_peer_enable[1] = 1'b0;
    run(500);
    if (rx_flow_up[1]) fail("source 1 UP while disabled");
    cfg_peer_enable[3:2] = 2'b00;
    cfg_peer_enable[5]   = 1'b0;
    run(2000);
    cfg_peer_enable[1]   = 1'b1;
    cfg_peer_enable[3:2] = 2'b11;
    cfg_peer_enable[5]   = 1'b1;
    run(3000);
    for (int s = 0; s < 6; s++) if (!rx_flow_up[s]) fail($sformatf("source %0d not back UP", s));
    node_active = 1'b0;
    run(300);
    if (rx_flow_up != '0) fail("flows UP while the node is not active");
    node_active = 1'b1;
    run(4000);
    for (int s = 0; s < 6; s++) if (!rx_flow_up[s]) fail($sformatf("source %0d not UP again", s));
  endtask

  // The node stops being active while CREDITs wait for ready
  task automatic test_node_drop();
    active_sources = 6;
    start_sources(6);
    ready_percent = 20;
    run(2000);
    for (int round = 0; round < 16; round++) begin
      node_active = 1'b0;
      run(rand_range(1, 40));
      node_active = 1'b1;
      run(rand_range(400, 900));
    end
    ready_percent = 100;
    run(4000);
    for (int s = 0; s < 6; s++) if (!rx_flow_up[s]) fail($sformatf("source %0d not UP again", s));
    $display("CREDITs withdrawn as the node stopped being active %0d", count_withdrawn);
    if (count_withdrawn == 0) fail("no CREDIT was withdrawn");
  endtask

  // Reset in the middle of traffic
  task automatic test_reset_mid();
    longint granted_before[NUM_NODES];
    start_sources(active_sources);
    run(2500);
    @(negedge clk);
    rst_n = 1'b0;
    run(6);
    env_reset();
    for (int s = 0; s < NUM_NODES; s++) granted_before[s] = m_granted_total[s];
    rst_n = 1'b1;
    run(5000);
    for (int s = 0; s < active_sources; s++) begin
      if (!rx_flow_up[s]) fail($sformatf("source %0d not UP after the reset", s));
      if (source_granted(s) == granted_before[s])
        fail($sformatf("source %0d not granted after the reset", s));
    end
  endtask

  // A source whose window is full while another is served must not bank
  // deficit for the time when its consumer resumes
  task automatic test_idle_no_bank();
    longint start_granted[2];
    real    share;
    start_sources(2);
    run(2000);
    hold_source[1] = 1'b1;
    run(4000);
    hold_source[1] = 1'b0;
    run(200);
    for (int s = 0; s < 2; s++) start_granted[s] = m_granted_total[s];
    run(1000);
    share = real'(m_granted_total[1] - start_granted[1]) /
        real'(m_granted_total[0] - start_granted[0] + m_granted_total[1] - start_granted[1]);
    $display("source 1 share after its window reopened: %.4f", share);
    if (share < 0.45 || share > 0.55) fail($sformatf("source 1 share %.4f, expected 0.5", share));
  endtask

  // Backlog reported exactly, STATUS often, so that STATUS and grants of one
  // source meet and no grant may pass the cells the peer holds
  task automatic test_exact_backlog();
    start_sources(4);
    run(6000);
    arrival_percent = 0;
    run(4000);
    for (int s = 0; s < 4; s++) begin
      if (p_backlog[s] != 0 || m_limit[s] != p_sent[s])
        fail($sformatf(
             "source %0d: backlog %0d left, LIMIT %0d, sent %0d",
             s,
             p_backlog[s],
             m_limit[s],
             p_sent[s]
             ));
    end
  endtask

  // Every source is served its CREDIT while link transmit takes fewer
  // CREDITs than the grants would fill
  task automatic test_credit_fair();
    start_sources(NUM_NODES);
    run(12000);
    for (int s = 0; s < NUM_NODES; s++) begin
      if (m_count_credits[s] < 20)
        fail($sformatf("source %0d got %0d CREDITs", s, m_count_credits[s]));
    end
  endtask

  // One UP flow without grants gets one refresh CREDIT per period
  task automatic test_refresh_count();
    int credits;
    cfg_peer_enable[0] = 1'b1;
    p_silent[0] = 1'b1;
    directed_status(0, 16'd1, 16'd0, 16'd0, 1'b1);
    run(4 * refresh);
    credits = m_count_credits[0];
    run(200 * refresh);
    credits = m_count_credits[0] - credits;
    if (credits < 199 || credits > 201)
      fail($sformatf("%0d refresh CREDITs in 200 refresh periods", credits));
  endtask

  // Flows that come up right after reset are refilled from the first
  // products of weight and quantum
  task automatic test_fast_start();
    longint start_granted[2];
    real    share;
    for (int s = NUM_NODES - 2; s < NUM_NODES; s++) begin
      p_timer[s] = 0;
      cfg_peer_enable[s] = 1'b1;
      p_enabled[s] = 1'b1;
    end
    run(100);
    for (int s = 0; s < 2; s++) start_granted[s] = m_granted_total[NUM_NODES-2+s];
    run(3000);
    share = real'(m_granted_total[NUM_NODES-2] - start_granted[0]) /
        real'(m_granted_total[NUM_NODES-2] - start_granted[0] + m_granted_total[NUM_NODES-1] -
              start_granted[1]);
    $display("weight 1 share beside weight 2: %.4f", share);
    if (share < 0.31 || share > 0.36) fail($sformatf("weight 1 share %.4f, expected 0.333", share));
  endtask

  // Random configuration, delays, losses, disables and ready
  task automatic test_random();
    $display("random: %0d sources, quantum %0d, rate %0d, depth %0d, refresh %0d", active_sources,
             quantum, rate, depth, refresh);
    start_sources(active_sources);
    for (int round = 0; round < 12; round++) begin
      run(rand_range(500, 2000));
      case (rand_range(
          0, 3
      ))
        0: cfg_peer_enable[rand_range(0, active_sources-1)] ^= 1'b1;
        1: begin
          node_active = 1'b0;
          run(rand_range(1, 50));
          node_active = 1'b1;
        end
        2: weights[rand_range(0, NUM_NODES-1)] = rand_range(0, 9);
        default: quantum = rand_range(1, 12);
      endcase
      apply_config();
    end
    for (int s = 0; s < active_sources; s++) cfg_peer_enable[s] = 1'b1;
    run(4000);
    for (int s = 0; s < active_sources; s++) begin
      if (!rx_flow_up[s]) fail($sformatf("source %0d not UP at the end", s));
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    for (int s = 0; s < NUM_NODES; s++) begin
      weights[s] = 1;
      p_epoch[s] = 0;
      p_enabled[s] = 1'b0;
      p_silent[s] = 1'b0;
      hold_source[s] = 1'b0;
      m_granted_total[s] = 0;
      m_count_credits[s] = 0;
    end
    status_drive = '{default: 0};
    status_taken = '{default: 0};
    case (test_name)
      "smoke": begin
        loss_percent = 1;
        noise_percent = 5;
        weights[1] = 2;
        weights[2] = 3;
      end
      "resync_rate": refresh = 200;
      "status_reorder": weights[0] = 8;
      "one_source_room_two": begin
        active_sources = 1;
        quantum = 8;
        depth = 64;
        rate = 512;
      end
      "shares_1248": begin
        interval_check = 1'b1;
        rate = 384;
        depth = 32;
        weights[0] = 1;
        weights[1] = 2;
        weights[2] = 4;
        weights[3] = 8;
      end
      "rate_1_0", "rate_1_5": begin
        interval_check = 1'b1;
        rate = test_name == "rate_1_0" ? 256 : 384;
        depth = 32;
      end
      "exact_backlog": begin
        infinite_backlog = 1'b0;
        backlog_level = 3000;
        arrival_percent = 30;
        status_every = 1;
        delay_min = 2;
        delay_max = 6;
        rate = 512;
        quantum = 8;
      end
      "credit_fair": begin
        active_sources = NUM_NODES;
        ready_percent = 60;
        rate = 384;
      end
      "refresh_count": refresh = 64;
      "fast_start": begin
        peer_quiet = 0;
        delay_min = 1;
        delay_max = 3;
        weights[NUM_NODES-2] = 1;
        weights[NUM_NODES-1] = 2;
      end
      "random": begin
        active_sources = rand_range(2, NUM_NODES);
        quantum = rand_range(1, 12);
        rate = rand_range(64, 600);
        depth = rand_range(2 * (quantum < 4 ? 4 : quantum), 64);
        refresh = rand_range(2 * NUM_NODES, 400);
        delay_min = rand_range(2, 30);
        delay_max = delay_min + rand_range(0, 60);
        consumer_percent = rand_range(50, 100);
        ready_percent = rand_range(60, 100);
        loss_percent = rand_range(0, 2);
        noise_percent = rand_range(0, 10);
        status_every = rand_range(4, 40);
        for (int s = 0; s < NUM_NODES; s++) weights[s] = rand_range(0, 9);
        refresh_check = 1'b0;
      end
      default: ;
    endcase
    for (int s = 0; s < NUM_NODES; s++) p_backlog[s] = backlog_level;
    apply_config();
    model_reset();
    env_reset();
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
    node_active = 1'b1;
    rate_start = cycle;

    case (test_name)
      "smoke": test_smoke();
      "init_restart": test_init_restart();
      "status_reorder": test_status_reorder();
      "resync_rate": test_resync_rate();
      "one_source_room_two": test_one_source_room_two();
      "shares_1248": test_shares();
      "rate_1_0", "rate_1_5": test_rate();
      "peer_disable": test_peer_disable();
      "node_drop": test_node_drop();
      "reset_mid": test_reset_mid();
      "idle_no_bank": test_idle_no_bank();
      "exact_backlog": test_exact_backlog();
      "credit_fair": test_credit_fair();
      "refresh_count": test_refresh_count();
      "fast_start": test_fast_start();
      "random": test_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    run(20);

    $display("ACK %0d, RESYNC %0d, CREDIT %0d, flush %0d, STATUS down %0d, cells granted %0d",
             count_ack, count_resync, count_credit, count_flush, count_status_down, granted_total);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #1;
    wait (cycle >= watchdog_cycles);
    $fatal(1, "watchdog: test ran past %0d cycles", watchdog_cycles);
  end

endmodule
