// =============================================================================
// ick_fab_node.svh : behavioural fabric node for the peers
// =============================================================================

// -----------------------------------------------------------------------------
// Upstream traffic of a node, per destination
// -----------------------------------------------------------------------------
typedef enum int {U_OFF, U_SATURATE, U_BERNOULLI, U_ONOFF} upstream_mode_t;

class fab_traffic;
  upstream_mode_t mode      [NN];
  real            load      [NN];
  int             burst_on;
  int             burst_off;
  int             cap;
  bit             on        [NN];
  int             left      [NN];

  function new();
    foreach (mode[d]) begin
      mode[d] = U_OFF;
      load[d] = 0.0;
      on[d]   = 0;
      left[d] = 0;
    end
    burst_on  = 200;
    burst_off = 200;
    cap       = 4096;
  endfunction

  function void set_all(upstream_mode_t m, real l, int self);
    foreach (mode[d]) begin
      mode[d] = (d == self) ? U_OFF : m;
      load[d] = l;
    end
  endfunction

  // New cells for destination d this cycle
  function int arrivals(int d, int queued);
    case (mode[d])
      U_SATURATE:  return (queued < cap) ? cap - queued : 0;
      U_BERNOULLI: return (queued < cap && chance(load[d])) ? 1 : 0;
      U_ONOFF: begin
        if (left[d] <= 0) begin
          on[d]   = !on[d];
          left[d] = on[d] ? range(burst_on / 2, burst_on * 3 / 2) : range(burst_off / 2, burst_off * 3 / 2);
        end
        left[d]--;
        return (on[d] && queued < cap && chance(load[d])) ? 1 : 0;
      end
      default:     return 0;
    endcase
  endfunction
endclass

// -----------------------------------------------------------------------------
// Behavioural node
// -----------------------------------------------------------------------------
// Sender and receiver sides of the protocol for every other node, with its
// own upstream queues and an ideal consumer. It is the independent
// implementation the block is run against: the block's cells are delivered
// here and its credits come from here.
class fab_node;
  string         name;
  fab_cfg        cfg;
  fab_fabric     fabric;
  fab_scoreboard sb;
  fab_traffic    traffic;
  int            end_id;
  bit            trace;
  int            data_per_cycle;
  bit            one_per_flow;

  // node quiet
  bit            active;
  int            quiet_count;

  // upstream
  int            queued      [NN];
  int            next_index  [NN];

  // sender flows
  int            tx_state    [NN];
  int            tx_quiet    [NN];
  int            tx_wait     [NN];
  int            tx_refresh  [NN];
  int            tx_limit    [NN];
  int            tx_sent     [NN];
  int            tx_number   [NN];
  int            st_sent     [NN];
  int            st_backlog  [NN];
  bit            st_due      [NN];
  int            st_pointer;
  int            tx_pointer;

  // receiver flows
  bit            rx_up       [NN];
  int            rx_expected [NN];
  int            rx_granted  [NN];
  int            rx_reported [NN];
  int            rx_number   [NN];
  int            rx_backlog  [NN];
  int            rx_known    [NN];
  longint        rx_marks_at [NN][$];
  int            rx_marks_to [NN][$];
  bit            slot_full   [NN][];
  bit [31:0]     slot_data   [NN][];
  bit            slot_eop    [NN][];
  bit            cr_due      [NN];
  bit            cr_ack      [NN];
  bit            cr_resync   [NN];
  int            cr_refresh  [NN];
  longint        resync_at   [NN];
  int            cr_pointer;
  int            grant_pointer;
  int            release_pointer;
  real           tokens;

  // outputs
  word_t         out_ctrl    [$];
  word_t         out_data    [$];
  int            link_pointer;

  // counts
  longint        delivered   [NN];
  longint        lost        [NN];
  longint        stale       [NN];
  longint        duplicate   [NN];
  longint        out_of_window [NN];
  longint        flow_down   [NN];
  longint        restart_drops [NN];
  longint        cells_sent  [NN];
  longint        credits_sent;
  longint        status_sent;
  longint        skips_early;

  function new(string name, fab_cfg cfg, fab_fabric fabric, fab_scoreboard sb, int end_id);
    this.name      = name;
    this.cfg       = cfg;
    this.fabric    = fabric;
    this.sb        = sb;
    this.end_id    = end_id;
    traffic        = new();
    trace          = $test$plusargs("NODE_TRACE");
    data_per_cycle = 2;
    one_per_flow   = 1;
    foreach (next_index[d]) next_index[d] = 0;
    foreach (slot_full[s]) begin
      slot_full[s] = new[cfg.window];
      slot_data[s] = new[cfg.window];
      slot_eop[s]  = new[cfg.window];
    end
    reset();
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Counts restart at zero and every flow is down. Payload indices go on, so
  // a payload stays unique over the run.
  function void reset();
    active      = 0;
    quiet_count = cfg.quiet;
    foreach (tx_state[n]) begin
      queued[n]      = 0;
      tx_state[n]    = S_DOWN;
      tx_quiet[n]    = cfg.quiet;
      tx_wait[n]     = 0;
      tx_refresh[n]  = 0;
      tx_limit[n]    = 0;
      tx_sent[n]     = 0;
      tx_number[n]   = 0;
      st_sent[n]     = 0;
      st_backlog[n]  = 0;
      st_due[n]      = 0;
      rx_up[n]       = 0;
      rx_expected[n] = 0;
      rx_granted[n]  = 0;
      rx_reported[n] = 0;
      rx_number[n]   = 0;
      rx_backlog[n]  = 0;
      rx_known[n]    = 0;
      rx_marks_at[n].delete();
      rx_marks_to[n].delete();
      for (int i = 0; i < slot_full[n].size(); i++) slot_full[n][i] = 0;
      cr_due[n]      = 0;
      cr_ack[n]      = 0;
      cr_resync[n]   = 0;
      cr_refresh[n]  = 0;
      resync_at[n]   = -(64'sd1 << 40);
      delivered[n]     = 0;
      lost[n]          = 0;
      stale[n]         = 0;
      duplicate[n]     = 0;
      out_of_window[n] = 0;
      flow_down[n]     = 0;
      restart_drops[n] = 0;
      cells_sent[n]    = 0;
    end
    st_pointer      = 0;
    tx_pointer      = 0;
    cr_pointer      = 0;
    grant_pointer   = 0;
    release_pointer = 0;
    tokens          = 0.0;
    link_pointer    = 0;
    credits_sent    = 0;
    status_sent     = 0;
    skips_early     = 0;
    out_ctrl.delete();
    out_data.delete();
  endfunction

  function int node_id();
    return cfg.node_id;
  endfunction

  function int backlog_of(int d);
    return (queued[d] > 16'hffff) ? 16'hffff : queued[d];
  endfunction

  // ---------------------------------------------------------------------------
  // Sender flow
  // ---------------------------------------------------------------------------
  function void tx_down(int d);
    if (trace) note(name, $sformatf("flow to %0d down from state %0d", d, tx_state[d]));
    tx_state[d]   = S_DOWN;
    tx_quiet[d]   = cfg.quiet;
    st_due[d]     = 0;
  endfunction

  function void take_credit(msg_t m);
    int d = m.src;
    if (m.resync) begin
      if (tx_state[d] == S_UP) tx_down(d);
      return;
    end
    if (trace) note(name, $sformatf("state %0d takes %s", tx_state[d], msg_text(m)));
    if (m.ack && (tx_state[d] == S_INIT || tx_state[d] == S_WAIT)) begin
      if (tx_state[d] == S_INIT) tx_wait[d] = cfg.quiet;
      tx_state[d] = S_WAIT;
      tx_sent[d]  = m.base;
      tx_limit[d] = m.limit;
      return;
    end
    if ((tx_state[d] == S_WAIT || tx_state[d] == S_UP) && newer(m.limit, tx_limit[d]))
      tx_limit[d] = m.limit;
  endfunction

  function void tx_flows();
    foreach (tx_state[d]) begin
      if (d == cfg.node_id) continue;
      if (tx_state[d] != S_DOWN && (!active || !cfg.peer_enable[d])) tx_down(d);
      case (tx_state[d])
        S_DOWN: begin
          if (tx_quiet[d] > 0) tx_quiet[d]--;
          else if (active && cfg.peer_enable[d]) begin
            tx_state[d]   = S_INIT;
            tx_refresh[d] = cfg.refresh;
            st_due[d]     = 1;
          end
        end
        S_INIT: begin
          if (tx_refresh[d] > 0) tx_refresh[d]--;
          else begin
            tx_refresh[d] = cfg.refresh;
            st_due[d]     = 1;
          end
        end
        S_WAIT, S_UP: begin
          int b = backlog_of(d);
          if (tx_state[d] == S_WAIT) begin
            if (tx_wait[d] > 0) tx_wait[d]--;
            else tx_state[d] = S_UP;
          end
          if ((b == 0) != (st_backlog[d] == 0)) st_due[d] = 1;
          if (diff16(tx_sent[d], st_sent[d]) >= cfg.status_step && cfg.status_step > 0) st_due[d] = 1;
          if (((b > st_backlog[d]) ? b - st_backlog[d] : st_backlog[d] - b) >= cfg.status_step &&
              cfg.status_step > 0) st_due[d] = 1;
          if (tx_refresh[d] > 0) tx_refresh[d]--;
          else begin
            tx_refresh[d] = cfg.refresh;
            st_due[d]     = 1;
          end
        end
      endcase
    end
  endfunction

  function void tx_status();
    for (int k = 0; k < NN; k++) begin
      int d = (st_pointer + k) % NN;
      if (st_due[d] && tx_state[d] != S_DOWN) begin
        msg_t m = msg_blank(T_STATUS, cfg.node_id, d);
        m.number     = tx_number[d];
        m.init       = (tx_state[d] == S_INIT);
        m.sent       = tx_sent[d];
        m.backlog    = backlog_of(d);
        tx_number[d] = add16(tx_number[d], 1);
        st_sent[d]    = tx_sent[d];
        st_backlog[d] = m.backlog;
        st_due[d]     = 0;
        out_ctrl.push_back(encode(m));
        status_sent++;
        st_pointer = (d + 1) % NN;
        return;
      end
    end
  endfunction

  function void tx_data();
    int n = 0;
    for (int k = 0; k < NN && n < data_per_cycle; k++) begin
      int d = (tx_pointer + k) % NN;
      int per_flow = one_per_flow ? 1 : data_per_cycle;
      for (int j = 0; j < per_flow && n < data_per_cycle; j++) begin
        msg_t m;
        if (tx_state[d] != S_UP || queued[d] == 0 || diff16(tx_limit[d], tx_sent[d]) == 0 ||
            diff16(tx_limit[d], tx_sent[d]) > 32768) break;
        m      = msg_blank(T_DATA, cfg.node_id, d);
        m.seq  = tx_sent[d];
        m.eop  = $urandom_range(1);
        m.data = token(cfg.node_id, d, next_index[d]);
        next_index[d]++;
        tx_sent[d] = add16(tx_sent[d], 1);
        queued[d]--;
        cells_sent[d]++;
        out_data.push_back(encode(m));
        n++;
      end
    end
    tx_pointer = (tx_pointer + 1) % NN;
  endfunction

  // ---------------------------------------------------------------------------
  // Receiver flow
  // ---------------------------------------------------------------------------
  function void flush_window(int s);
    for (int i = 0; i < slot_full[s].size(); i++)
      if (slot_full[s][i]) begin
        slot_full[s][i] = 0;
        restart_drops[s]++;
      end
    rx_marks_at[s].delete();
    rx_marks_to[s].delete();
    rx_known[s] = rx_expected[s];
  endfunction

  function void want_resync(int s);
    if (now - resync_at[s] >= cfg.refresh) begin
      cr_resync[s] = 1;
      resync_at[s] = now;
    end
  endfunction

  // Sequence numbers below upto are known to have been sent
  function void known(int s, int upto);
    if (!newer(rx_known[s], rx_expected[s])) rx_known[s] = rx_expected[s];
    if (newer(upto, rx_known[s])) begin
      rx_known[s] = upto;
      rx_marks_to[s].push_back(upto);
      rx_marks_at[s].push_back(now);
    end
  endfunction

  function void take_data(msg_t m);
    int s = m.src;
    int d;
    if (!rx_up[s] || !cfg.peer_enable[s]) begin
      flow_down[s]++;
      want_resync(s);
      return;
    end
    d = diff16(m.seq, rx_expected[s]);
    if (d < cfg.window) begin
      int slot = m.seq % cfg.window;
      if (slot_full[s][slot]) begin
        duplicate[s]++;
        return;
      end
      slot_full[s][slot] = 1;
      slot_data[s][slot] = m.data;
      slot_eop[s][slot]  = m.eop;
      known(s, m.seq);
    end else if (d >= 32768) begin
      stale[s]++;
    end else begin
      out_of_window[s]++;
      fail(name, $sformatf("out-of-window arrival %s, expected %0d", msg_text(m), rx_expected[s]));
    end
  endfunction

  function void take_status(msg_t m);
    int s = m.src;
    if (m.init) begin
      if (!cfg.peer_enable[s]) return;
      flush_window(s);
      if (sb != null) sb.flush(s, cfg.node_id);
      rx_reported[s] = rx_expected[s];
      rx_number[s]   = m.number;
      rx_backlog[s]  = m.backlog;
      rx_up[s]       = 1;
      cr_ack[s]      = 1;
      cr_refresh[s]  = cfg.refresh;
      return;
    end
    if (!rx_up[s]) begin
      flow_down[s]++;
      want_resync(s);
      return;
    end
    if (newer(m.number, rx_number[s])) begin
      rx_number[s]   = m.number;
      rx_reported[s] = m.sent;
      rx_backlog[s]  = m.backlog;
      known(s, m.sent);
    end
  endfunction

  function void rx_down(int s);
    if (rx_up[s]) begin
      flush_window(s);
      if (sb != null) sb.flush(s, cfg.node_id);
    end
    rx_up[s] = 0;
  endfunction

  // Marks the head has passed are dropped at once, or they would look new
  // again once the count wraps
  function void drop_marks(int s);
    while (rx_marks_to[s].size() > 0 && !newer(rx_marks_to[s][0], rx_expected[s])) begin
      void'(rx_marks_to[s].pop_front());
      void'(rx_marks_at[s].pop_front());
    end
  endfunction

  virtual function bit can_release();
    return 1;
  endfunction

  virtual function void deliver_cell(int s, bit [31:0] data, bit eop);
    void'(sb.deliver(s, cfg.node_id, data, eop, name));
  endfunction

  // Release in order, at most two cells a cycle, then one skip
  function void rx_release();
    int n = 0;
    for (int k = 0; k < NN && n < LANES; k++) begin
      int s = (release_pointer + k) % NN;
      while (rx_up[s] && n < LANES && slot_full[s][rx_expected[s] % cfg.window] && can_release()) begin
        int slot = rx_expected[s] % cfg.window;
        slot_full[s][slot] = 0;
        deliver_cell(s, slot_data[s][slot], slot_eop[s][slot]);
        delivered[s]++;
        rx_expected[s] = add16(rx_expected[s], 1);
        n++;
      end
      drop_marks(s);
    end
    release_pointer = (release_pointer + 1) % NN;

    for (int k = 0; k < NN; k++) begin
      int s = (release_pointer + k) % NN;
      if (!rx_up[s] || slot_full[s][rx_expected[s] % cfg.window]) continue;
      drop_marks(s);
      if (rx_marks_to[s].size() > 0 && now - rx_marks_at[s][0] >= cfg.loss_timeout) begin
        if (trace) note(name, $sformatf("skip %0d of %0d, known since %0d up to %0d", rx_expected[s], s,
                                        rx_marks_at[s][0], rx_marks_to[s][0]));
        lost[s]++;
        rx_expected[s] = add16(rx_expected[s], 1);
        break;
      end
    end
  endfunction

  // One grant a cycle, round robin over the eligible sources
  function void rx_grant();
    tokens += cfg.rate_cells();
    if (tokens > cfg.depth) tokens = cfg.depth;
    for (int k = 0; k < NN; k++) begin
      int s = (grant_pointer + k) % NN;
      int outstanding;
      int demand;
      int room;
      int grant;
      if (!rx_up[s] || tokens < 1.0) continue;
      outstanding = diff16(rx_granted[s], rx_reported[s]);
      if (outstanding > 32768) outstanding = 0;
      demand = rx_backlog[s] - outstanding;
      room   = cfg.window - diff16(rx_granted[s], rx_expected[s]);
      if (demand <= 0 || room <= 0) continue;
      grant = cfg.quantum;
      if (demand < grant) grant = demand;
      if (room < grant) grant = room;
      if (int'(tokens) < grant) grant = int'(tokens);
      rx_granted[s] = add16(rx_granted[s], grant);
      tokens -= grant;
      cr_due[s] = 1;
      grant_pointer = (s + 1) % NN;
      return;
    end
  endfunction

  function void rx_credit();
    foreach (cr_refresh[s])
      if (rx_up[s]) begin
        if (cr_refresh[s] > 0) cr_refresh[s]--;
        else begin
          cr_refresh[s] = cfg.refresh;
          cr_due[s]     = 1;
        end
      end
    for (int pass = 0; pass < 2; pass++)
      for (int k = 0; k < NN; k++) begin
        int s = (cr_pointer + k) % NN;
        bit pick = (pass == 0) ? (cr_ack[s] || cr_resync[s]) : (cr_due[s] && rx_up[s]);
        if (pick) begin
          msg_t m = msg_blank(T_CREDIT, cfg.node_id, s);
          m.limit  = rx_granted[s];
          m.base   = rx_expected[s];
          m.ack    = cr_ack[s] && rx_up[s];
          m.resync = cr_resync[s] && !m.ack;
          if (m.ack) cr_ack[s] = 0;
          else if (m.resync) cr_resync[s] = 0;
          if (!m.resync) cr_due[s] = 0;
          cr_pointer = (s + 1) % NN;
          out_ctrl.push_back(encode(m));
          credits_sent++;
          return;
        end
      end
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------
  function void take(word_t w);
    msg_t m = decode(w);
    if (!active) return;
    if (m.dst != cfg.node_id || m.src == cfg.node_id || m.kind == T_NONE) return;
    case (m.kind)
      T_DATA:   take_data(m);
      T_CREDIT: take_credit(m);
      T_STATUS: take_status(m);
    endcase
  endfunction

  function void step();
    flight_t f;

    // words from the links
    for (int l = 0; l < num_links; l++)
      if (fabric.expire(end_id, l) && fabric.head(end_id, l, f)) begin
        fabric.taken(end_id, l);
        if (!f.error) take(f.word);
      end

    // node quiet
    if (!cfg.enable) begin
      active      = 0;
      quiet_count = cfg.quiet;
    end else if (quiet_count > 0) begin
      quiet_count--;
      active = 0;
    end else begin
      active = 1;
    end
    foreach (rx_up[s]) if (rx_up[s] && (!active || !cfg.peer_enable[s])) rx_down(s);

    // upstream
    foreach (queued[d]) if (d != cfg.node_id) queued[d] += traffic.arrivals(d, queued[d]);

    tx_flows();
    rx_release();
    rx_grant();
    if (active) begin
      rx_credit();
      tx_status();
      tx_data();
    end

    // words onto the links, control first
    for (int k = 0; k < num_links; k++) begin
      int l = (link_pointer + k) % num_links;
      if (!cfg.link_enable[l] || !fabric.link_ok[end_id][l]) continue;
      if (out_ctrl.size() > 0) fabric.send(end_id, l, out_ctrl.pop_front());
      else if (out_data.size() > 0) fabric.send(end_id, l, out_data.pop_front());
    end
    link_pointer = (link_pointer + 1) % num_links;
  endfunction

  function bit idle();
    foreach (queued[d]) if (queued[d] > 0 && tx_state[d] == S_UP) return 0;
    return out_ctrl.size() == 0 && out_data.size() == 0;
  endfunction
endclass
