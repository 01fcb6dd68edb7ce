// =============================================================================
// ick_fab_model.svh : transaction-level reference model of one block
// =============================================================================

// -----------------------------------------------------------------------------
// A transmit cell waiting for its link
// -----------------------------------------------------------------------------
typedef struct {
  tx_cell_t item;
  int       seq;
  longint   taken_at;
  bit       must_send;
  bit       seen;
  bit       was_up;
  bit       up_through;
  bit       withdrawn;
} tx_wait_t;

typedef struct {
  longint at;
  int     sent;
  int     backlog;
} status_taken_t;

typedef bit [31:0] payload_list_t [$];

// -----------------------------------------------------------------------------
// Reference model
// -----------------------------------------------------------------------------
// Driven by what the port agent sees, it follows both sides of every flow of
// the block and checks each output against the specification, within the
// freedom the specification leaves: which link carries a word, the exact
// cycle of a grant, and the few cycles a CREDIT takes to apply.
class fab_model;
  // A message leaves some cycles after the state it carries was taken:
  // values that old still count.
  localparam int HISTORY = 64;

  string         name;
  fab_cfg        cfg;
  fab_scoreboard sb;
  bit            check_latency;
  bit            trace;
  bit            check_tx_latency;
  int            expire_after;
  bit            check_status_step;

  // sender side, per destination
  int            tx_state    [NN];
  int            tx_base     [NN];
  int            tx_limit    [NN];
  longint        tx_limit_at [NN];
  int            tx_limit_old [NN];
  int            tx_next     [NN];
  int            tx_up_sent  [NN];
  longint        tx_ack_at   [NN];
  longint        tx_down_at  [NN];
  longint        tx_pulses   [NN];
  longint        taken       [NN];
  longint        last_taken_at;
  int            last_taken_dest;
  longint        last_credit_in_at [NN];
  int            tx_pulsed_to [NN];
  tx_wait_t      tx_wait     [NN][$];
  int            st_number   [NN];
  bit            st_seen     [NN];
  longint        st_ahead    [NN][int];
  longint        cr_shown_at [NN];
  int            sent_hist   [NN][$];
  longint        sent_hist_at [NN][$];
  int            backlog_hist [NN][$];
  longint        backlog_hist_at [NN][$];
  int            st_sent_last [NN];
  int            st_backlog_last [NN];
  bit            st_last_valid [NN];
  longint        st_spare_at [NN];
  longint        zero_cross_at [NN];
  bit            status_gap  [NN];

  // words link transmit held when the node stopped being active
  bit            stop_pending;
  bit            held_cell   [bit [31:0]];
  longint        held_words;
  longint        held_cells;

  // receiver side, per source
  bit            rx_up       [NN];
  int            rx_head     [NN];
  int            rx_limit    [NN];
  bit            rx_limit_seen [NN];
  longint        rx_resync_at [NN];
  status_taken_t rx_status   [NN][$];
  int            rx_number   [NN];
  bit            rx_number_seen [NN];
  longint        arrived_at  [bit [31:0]];
  bit            in_order    [bit [31:0]];

  // the window as the model can know it, per source
  bit [31:0]     stored      [NN][int];
  longint        stored_at   [NN][int];
  int            known_to    [NN][$];
  longint        known_at    [NN][$];
  int            rep_sent    [NN];
  bit            rep_seen    [NN];
  int            unsure_seq  [bit [31:0]];
  bit            doomed      [bit [31:0]];

  // grants against the rate
  longint        granted_total;
  longint        rate_from;

  // counters as the block must count them
  longint        cnt         [counter_t][NN];
  longint        cnt_lo      [counter_t][NN];
  longint        clr_lo      [counter_t][NN];
  longint        lost_base   [NN];
  longint        maybe_base  [NN];
  longint        clr_hi      [counter_t][NN];

  // figures
  int            max_tx_latency;
  int            max_rx_latency;
  int            max_credit_latency;
  longint        rx_latency_cells;
  longint        pulse_due   [NN];
  bit            log_on;
  int            log_src     [$];
  int            log_seq     [$];
  longint        log_at      [$];
  bit            log_release [$];
  longint        words_out   [4];
  longint        credit_msgs;
  longint        status_msgs;

  function new(string name, fab_cfg cfg, fab_scoreboard sb);
    this.name = name;
    this.cfg  = cfg;
    this.sb   = sb;
    check_latency    = 0;
    trace            = $test$plusargs("MODEL_TRACE");
    check_tx_latency = 1;
    expire_after     = 6;
    check_status_step = 0;
    reset();
    foreach (words_out[i]) words_out[i] = 0;
    held_words  = 0;
    held_cells  = 0;
    credit_msgs = 0;
    status_msgs = 0;
  endfunction

  function void reset();
    foreach (tx_state[n]) begin
      tx_state[n]     = S_DOWN;
      tx_base[n]      = 0;
      tx_limit[n]     = 0;
      tx_limit_at[n]  = 0;
      tx_limit_old[n] = 0;
      tx_next[n]      = 0;
      tx_up_sent[n]   = 0;
      tx_ack_at[n]    = 0;
      last_credit_in_at[n] = -1;
      tx_down_at[n]   = -(64'sd1 << 40);
      tx_pulses[n]    = 0;
      taken[n]        = 0;
      tx_pulsed_to[n] = 0;
      tx_wait[n].delete();
      st_number[n]    = 0;
      st_seen[n]      = 0;
      st_ahead[n].delete();
      cr_shown_at[n]  = 0;
      sent_hist[n].delete();
      sent_hist_at[n].delete();
      backlog_hist[n].delete();
      backlog_hist_at[n].delete();
      backlog_hist[n].push_back(0);
      backlog_hist_at[n].push_back(now);
      st_last_valid[n] = 0;
      st_spare_at[n]   = -(64'sd1 << 40);
      zero_cross_at[n] = -(64'sd1 << 40);
      status_gap[n]    = 0;
      rx_up[n]        = 0;
      rx_head[n]      = 0;
      rx_limit[n]     = 0;
      rx_limit_seen[n] = 0;
      rx_resync_at[n] = -(64'sd1 << 40);
      rx_status[n].delete();
      rx_number[n]    = 0;
      rx_number_seen[n] = 0;
    end
    arrived_at.delete();
    in_order.delete();
    stop_pending = 0;
    held_cell.delete();
    foreach (stored[s]) begin
      stored[s].delete();
      stored_at[s].delete();
      known_to[s].delete();
      known_at[s].delete();
      rep_sent[s] = 0;
      rep_seen[s] = 0;
    end
    unsure_seq.delete();
    doomed.delete();
    // the block's LOST counts start again here
    foreach (lost_base[s]) begin
      lost_base[s]  = sb.lost[s][cfg.node_id];
      maybe_base[s] = sb.lost_maybe[s][cfg.node_id];
    end
    granted_total = 0;
    rate_from     = now;
    last_taken_at = -1;
    last_taken_dest = -1;
    for (int c = 0; c <= int'(C_LINK_DISCARDED); c++)
      for (int i = 0; i < NN; i++) begin
        cnt[counter_t'(c)][i]    = 0;
        cnt_lo[counter_t'(c)][i] = 0;
        clr_lo[counter_t'(c)][i] = 0;
        clr_hi[counter_t'(c)][i] = 0;
      end
    max_tx_latency     = 0;
    max_rx_latency     = 0;
    max_credit_latency = 0;
    rx_latency_cells   = 0;
    foreach (pulse_due[d]) pulse_due[d] = -1;
  endfunction

  // Arrivals and releases, for the recovery tests
  function void log_event(int src, int seq, bit released);
    if (!log_on) return;
    log_src.push_back(src);
    log_seq.push_back(seq);
    log_at.push_back(now);
    log_release.push_back(released);
  endfunction

  // Cover points, as hit counters printed at the end of a test
  longint        hits        [string];

  function void hit(string what);
    if (!hits.exists(what)) hits[what] = 0;
    hits[what]++;
  endfunction

  function void rate_changed();
    granted_total = 0;
    rate_from     = now;
  endfunction

  function void count(counter_t c, int i, bit certain = 1);
    cnt[c][i]++;
    if (certain) cnt_lo[c][i]++;
  endfunction

  function void note_sent(int d);
    sent_hist[d].push_back(tx_next[d]);
    sent_hist_at[d].push_back(now);
    while (sent_hist[d].size() > 1 && now - sent_hist_at[d][1] > HISTORY) begin
      void'(sent_hist[d].pop_front());
      void'(sent_hist_at[d].pop_front());
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Transmit lanes
  // ---------------------------------------------------------------------------
  // A cell sent with a credit, to a flow that has been up for a while, must
  // be sent. Otherwise the outcome is open unless the flow has been down for
  // a few cycles, and the link port then shows which it was.
  function void tx_taken(tx_cell_t c, bit up_now, bit up_before);
    int d = c.dest;
    tx_wait_t w;
    taken[d]++;
    w.item      = c;
    w.taken_at  = now;
    w.seq       = -1;
    w.must_send = c.credit && up_now && up_before && d != cfg.node_id;
    w.seen      = 0;
    w.was_up    = up_now || up_before;
    w.up_through = up_now && up_before;
    w.withdrawn  = 0;
    if (now == last_taken_at && last_taken_dest == d) hit("two_cells_one_destination");
    last_taken_at   = now;
    last_taken_dest = d;
    if (!up_now && !up_before) begin
      count(C_TX_FLOW_DOWN, d);
      return;
    end
    tx_wait[d].push_back(w);
  endfunction

  // A cell taken for a flow that stays up is sent unless it had no credit.
  // A cell not seen on a link by then was dropped, for NO_CREDIT when the
  // flow had no credit left and for FLOW_DOWN otherwise.
  function void tx_expire();
    // while the node may be stopping, a cell not yet on a link may be held
    if (stop_pending) return;
    foreach (tx_wait[d])
      while (tx_wait[d].size() > 0 && !tx_wait[d][0].seen && now - tx_wait[d][0].taken_at > expire_after) begin
        tx_wait_t w = tx_wait[d].pop_front();
        if (w.must_send && tx_down_at[d] < w.taken_at - 2)
          fail(name, $sformatf("cell %08h to %0d taken at %0d with a credit was not sent", w.item.data, d, w.taken_at));
        // a cell with a credit is never short of one, and a cell without
        // one to a flow that stayed up had none
        if (w.item.credit) count(C_TX_FLOW_DOWN, d);
        else if (w.up_through && tx_state[d] == S_UP && tx_down_at[d] < w.taken_at - 2) count(C_TX_NO_CREDIT, d);
        else if (tx_state[d] == S_UP && diff16(tx_limit[d], tx_next[d]) == 0) count(C_TX_NO_CREDIT, d, 0);
        else count(C_TX_FLOW_DOWN, d, 0);
        tx_retire(d);
      end
  endfunction

  // Cells leave the wait list in the order they were taken, so their
  // sequence numbers must follow on from the flow's sent count.
  function void tx_retire(int d);
    while (tx_wait[d].size() > 0 && tx_wait[d][0].seen) begin
      tx_wait_t w = tx_wait[d].pop_front();
      if (w.seq != tx_next[d])
        fail(name, $sformatf("DATA to %0d: cell %08h has seq %0d, the flow's sent count is %0d", d, w.item.data,
                             w.seq, tx_next[d]));
      tx_next[d] = add16(w.seq, 1);
      note_sent(d);
    end
  endfunction

  function void data_out(int l, msg_t m, longint shown_at);
    int d = m.dst;
    int k = -1;
    int latency;
    for (int i = 0; i < tx_wait[d].size(); i++)
      if (!tx_wait[d][i].seen && tx_wait[d][i].item.data == m.data) begin
        k = i;
        break;
      end
    if (k < 0 && held_cell.exists(m.data)) begin
      fail(name, $sformatf("DATA on link %0d was held when the node stopped being active and must have been dropped: %s",
                           l, msg_text(m)));
      return;
    end
    if (k < 0) begin
      fail(name, $sformatf("DATA on link %0d not taken on a transmit lane: %s", l, msg_text(m)));
      return;
    end
    for (int i = 0; i < tx_wait[d].size(); i++)
      if (tx_wait[d][i].seen && ((i < k) != newer(m.seq, tx_wait[d][i].seq)))
        fail(name, $sformatf("DATA to %0d: seq %0d out of the order in which the lanes took the cells", d, m.seq));
    if (m.eop != tx_wait[d][k].item.eop)
      fail(name, $sformatf("DATA %s: end of packet differs from the lane's %0d", msg_text(m), tx_wait[d][k].item.eop));
    if (!tx_wait[d][k].was_up)
      fail(name, $sformatf("DATA to %0d taken while its flow was not up: %s", d, msg_text(m)));
    if (!newer(tx_limit[d], m.seq) && !newer(tx_limit_old[d], m.seq))
      fail(name, $sformatf("DATA to %0d: seq %0d beyond the limit %0d", d, m.seq, tx_limit[d]));
    latency = int'(shown_at - tx_wait[d][k].taken_at);
    tx_wait[d][k].seen = 1;
    tx_wait[d][k].seq  = m.seq;
    count(C_TX_SENT, d);
    tx_retire(d);
    if (m.seq == 16'hffff) hit("sent_count_wrap");
    if (latency > max_tx_latency) max_tx_latency = latency;
    if (check_tx_latency && latency > 4)
      fail(name, $sformatf("DATA to %0d seq %0d on a link %0d cycles after its handshake", d, m.seq, latency));
  endfunction

  // ---------------------------------------------------------------------------
  // The node stops being active
  // ---------------------------------------------------------------------------
  // A word withdrawn from a link register as the node stopped being active.
  // A DATA word there had its number, so its cell was sent.
  function void word_withdrawn(int l, msg_t m);
    int d = m.dst;
    int k = -1;
    held_words++;
    hit("word_dropped_at_stop");
    if (m.kind != T_DATA) return;
    for (int i = 0; i < tx_wait[d].size(); i++)
      if (!tx_wait[d][i].seen && tx_wait[d][i].item.data == m.data) k = i;
    if (k < 0) begin
      fail(name, $sformatf("DATA withdrawn from link %0d not taken on a transmit lane: %s", l, msg_text(m)));
      return;
    end
    tx_wait[d][k].withdrawn = 1;
    tx_wait[d][k].seq       = m.seq;
  endfunction

  // Every cell taken on a lane and not yet on a link is dropped. A cell
  // taken with a credit in the last cycle in which the node was active, or
  // before, was sent and numbered, in lane order after the cells already
  // placed, and a later one was dropped for FLOW_DOWN. Words withdrawn from
  // the link registers date the stop to the cycle before. Without them, a
  // cell taken within two cycles of the fall of m_dest_up is left open
  // between sent and FLOW_DOWN.
  function void node_stopped(longint withdrawn_at);
    stop_pending = 0;
    foreach (tx_wait[d]) begin
      int     next = tx_next[d];
      longint down = (tx_state[d] == S_UP) ? now : tx_down_at[d];
      for (int i = 0; i < tx_wait[d].size(); i++) begin
        tx_wait_t w = tx_wait[d][i];
        msg_t     m;
        bit       numbered;
        if (w.seen) begin
          next = add16(w.seq, 1);
          continue;
        end
        if (withdrawn_at >= 0 && !w.withdrawn && w.taken_at >= withdrawn_at - 1) begin
          count(C_TX_FLOW_DOWN, d);
          continue;
        end
        if (withdrawn_at >= 0) numbered = w.withdrawn || (w.must_send && w.taken_at <= withdrawn_at - 2);
        else numbered = w.withdrawn || (w.must_send && down - w.taken_at >= 3);
        m        = msg_blank(T_DATA, cfg.node_id, d);
        m.seq    = w.withdrawn ? w.seq : next;
        m.eop    = w.item.eop;
        m.data   = w.item.data;
        next     = add16(m.seq, 1);
        if (numbered) count(C_TX_SENT, d);
        else begin
          hit("held_cell_outcome_open");
          count(C_TX_FLOW_DOWN, d, 0);
          if (!w.item.credit) count(C_TX_NO_CREDIT, d, 0);
        end
        held_cell[m.data] = 1;
        held_cells++;
        sb.held_dropped_cell(m, numbered);
      end
      tx_wait[d].delete();
      tx_next[d]    = next;
      status_gap[d] = 1;
      st_ahead[d].delete();
    end
  endfunction

  // The LOST counts of the scoreboard go on under the new number
  function void renumber(int id);
    foreach (lost_base[s]) begin
      lost_base[s]  = sb.lost[s][id] - (sb.lost[s][cfg.node_id] - lost_base[s]);
      maybe_base[s] = sb.lost_maybe[s][id] - (sb.lost_maybe[s][cfg.node_id] - maybe_base[s]);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Credits and destination up
  // ---------------------------------------------------------------------------
  function void pulse(int d, bit up);
    if (pulse_due[d] >= 0) begin
      int latency = int'(now - pulse_due[d]);
      if (latency > max_credit_latency) max_credit_latency = latency;
      if (check_latency && latency > 6)
        fail(name, $sformatf("first pulse to %0d %0d cycles after its CREDIT", d, latency));
      pulse_due[d] = -1;
    end
    tx_pulses[d]++;
    tx_pulsed_to[d] = add16(tx_pulsed_to[d], 1);
    if (!up) fail(name, $sformatf("m_credit[%0d] while m_dest_up[%0d] is low", d, d));
    if (newer(tx_pulsed_to[d], tx_limit[d]))
      fail(name, $sformatf("destination %0d: pulses since up reach %0d, past the limit %0d", d, tx_pulsed_to[d],
                           tx_limit[d]));
  endfunction

  function void dest_up_change(int d, bit up);
    if (trace) note(name, $sformatf("m_dest_up[%0d] = %0d in state %0d", d, up, tx_state[d]));
    if (up) begin
      if (d == cfg.node_id) fail(name, $sformatf("m_dest_up rose for the node's own number %0d", d));
      if (tx_state[d] != S_WAIT)
        fail(name, $sformatf("m_dest_up[%0d] rose without an ACK", d));
      else if (now - tx_ack_at[d] < cfg.quiet)
        fail(name, $sformatf("m_dest_up[%0d] rose %0d cycles after the ACK, before the quiet time %0d",
                             d, now - tx_ack_at[d], cfg.quiet));
      else if (now - tx_ack_at[d] > cfg.quiet + 16)
        fail(name, $sformatf("m_dest_up[%0d] rose %0d cycles after the ACK, quiet time %0d",
                             d, now - tx_ack_at[d], cfg.quiet));
      tx_state[d]     = S_UP;
      tx_pulses[d]    = 0;
      tx_up_sent[d]   = tx_next[d];
      tx_pulsed_to[d] = tx_next[d];
    end else begin
      hit("destination_down");
      tx_state[d]   = S_DOWN;
      tx_down_at[d] = now;
      pulse_due[d]  = -1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Words the block sends
  // ---------------------------------------------------------------------------
  function void word_out(int l, word_t w, longint shown_at);
    msg_t m = decode(w);
    words_out[m.kind]++;
    count(C_LINK_SENT, l);
    if (m.src != cfg.node_id)
      fail(name, $sformatf("link %0d word with source %0d, node is %0d: %s", l, m.src, cfg.node_id, msg_text(m)));
    if (m.kind == T_NONE || m.dst == cfg.node_id)
      fail(name, $sformatf("link %0d word not fit to send: %s", l, msg_text(m)));
    if (!spare_bits_clear(w))
      fail(name, $sformatf("link %0d word with unused body bits set: %s", l, msg_text(m)));
    case (m.kind)
      T_DATA:   data_out(l, m, shown_at);
      T_STATUS: status_out(m, shown_at);
      T_CREDIT: credit_out(m, shown_at);
      default: ;
    endcase
  endfunction

  // A DATA word discarded in its link register still used its number
  function void word_out_discarded(int l, msg_t m, longint shown_at);
    data_out(l, m, shown_at);
  endfunction

  // Numbers go up by one per STATUS. A STATUS held by a busy link can leave
  // after a later one, so a number ahead of the next is kept until the gap
  // fills, which must happen within a short time.
  function void status_number(int d, int number);
    // STATUS words dropped at a stop used up their numbers
    if (status_gap[d]) begin
      if (st_seen[d] && !newer(number, st_number[d]))
        fail(name, $sformatf("STATUS to %0d after the node stopped being active: number %0d, last %0d", d, number,
                             st_number[d]));
      status_gap[d] = 0;
      st_seen[d]    = 1;
      st_number[d]  = number;
      st_ahead[d].delete();
      return;
    end
    if (!st_seen[d]) begin
      if (number > 1) fail(name, $sformatf("first STATUS to %0d numbered %0d", d, number));
      st_seen[d]   = 1;
      st_number[d] = number;
      return;
    end
    if (number == add16(st_number[d], 1)) begin
      st_number[d] = number;
      while (st_ahead[d].exists(add16(st_number[d], 1))) begin
        st_ahead[d].delete(add16(st_number[d], 1));
        st_number[d] = add16(st_number[d], 1);
      end
    end else if (newer(number, st_number[d]) && !st_ahead[d].exists(number)) begin
      st_ahead[d][number] = now;
      hit("status_out_of_turn");
    end else begin
      fail(name, $sformatf("STATUS to %0d: number %0d again or out of turn, last %0d", d, number, st_number[d]));
    end
  endfunction

  function void status_gaps();
    foreach (st_ahead[d]) begin
      int n;
      if (st_ahead[d].first(n) && now - st_ahead[d][n] > 256) begin
        fail(name, $sformatf("STATUS to %0d: number %0d sent, %0d never", d, n, add16(st_number[d], 1)));
        st_ahead[d].delete();
      end
    end
  endfunction

  function void status_out(msg_t m, longint shown_at);
    int  d = m.dst;
    bit  ok = 0;
    if (trace) note(name, $sformatf("state %0d, sends %s shown at %0d", tx_state[d], msg_text(m), shown_at));
    status_msgs++;
    status_number(d, m.number);
    if (m.init) begin
      // an INIT placed before the block took the ACK leaves the flow in WAIT
      if (tx_state[d] == S_UP) fail(name, $sformatf("STATUS with INIT to %0d while its flow is up", d));
      else if (!(tx_state[d] == S_WAIT && shown_at <= tx_ack_at[d] + 8)) tx_state[d] = S_INIT;
      st_last_valid[d] = 0;
      return;
    end
    if (tx_state[d] != S_WAIT && tx_state[d] != S_UP && shown_at > tx_down_at[d] + 4)
      fail(name, $sformatf("STATUS without INIT to %0d in state %0d: %s", d, tx_state[d], msg_text(m)));
    for (int i = 0; i < sent_hist[d].size(); i++) if (sent_hist[d][i] == m.sent) ok = 1;
    if (m.sent == tx_next[d]) ok = 1;
    for (int i = 0; i < tx_wait[d].size(); i++) if (add16(tx_next[d], i + 1) == m.sent) ok = 1;
    if (!ok) fail(name, $sformatf("STATUS to %0d: sent %0d, the flow has sent %0d", d, m.sent, tx_next[d]));
    ok = 0;
    for (int i = 0; i < backlog_hist[d].size(); i++) if (backlog_hist[d][i] == m.backlog) ok = 1;
    if (!ok) fail(name, $sformatf("STATUS to %0d: backlog %0d never reported lately (last %0d)",
                                  d, m.backlog, backlog_hist[d][$]));
    status_step(m);
  endfunction

  // A STATUS without INIT is due when the backlog crosses zero, when the sent
  // count or the backlog has moved by STATUS_STEP since the last STATUS, and
  // once per refresh period. The values are carried a few cycles after the
  // trigger, so half a step is left as slack, and one STATUS per refresh
  // period without another reason is taken as the refresh.
  function void status_step(msg_t m);
    int d     = m.dst;
    int slack = cfg.status_step / 2;
    int moved = (m.backlog > st_backlog_last[d]) ? m.backlog - st_backlog_last[d] : st_backlog_last[d] - m.backlog;
    bit due   = !st_last_valid[d] || diff16(m.sent, st_sent_last[d]) >= cfg.status_step - slack ||
                moved >= cfg.status_step - slack || (m.backlog == 0) != (st_backlog_last[d] == 0) ||
                now - zero_cross_at[d] <= 8;
    int sent_before    = st_sent_last[d];
    int backlog_before = st_backlog_last[d];
    st_last_valid[d]   = 1;
    st_sent_last[d]    = m.sent;
    st_backlog_last[d] = m.backlog;
    if (due) return;
    if (now - st_spare_at[d] >= cfg.refresh - 8) begin
      st_spare_at[d] = now;
      return;
    end
    hit("status_not_due");
    if (check_status_step)
      fail(name, $sformatf("STATUS to %0d number %0d: sent %0d and backlog %0d, last STATUS %0d and %0d, STATUS_STEP %0d",
                           d, m.number, m.sent, m.backlog, sent_before, backlog_before, cfg.status_step));
  endfunction

  function void credit_out(msg_t m, longint shown_at);
    int s = m.dst;
    int reach;
    bit in_turn = shown_at > cr_shown_at[s];
    credit_msgs++;
    if (!in_turn) hit("credit_out_of_turn");
    if (m.ack) hit("ack_sent");
    if (m.resync) begin
      hit("resync_sent");
      if (m.ack) fail(name, $sformatf("CREDIT to %0d with both ACK and RESYNC", s));
      if (now - rx_resync_at[s] < cfg.refresh - 1)
        fail(name, $sformatf("RESYNC to %0d %0d cycles after the last, refresh period %0d",
                             s, now - rx_resync_at[s], cfg.refresh));
      rx_resync_at[s] = now;
      return;
    end
    if (!rx_up[s]) fail(name, $sformatf("CREDIT to %0d while its receiver flow is down: %s", s, msg_text(m)));
    if (rx_limit_seen[s] && newer(rx_limit[s], m.limit) && in_turn)
      fail(name, $sformatf("CREDIT to %0d: limit %0d older than %0d", s, m.limit, rx_limit[s]));
    reach = sb.reachable_head(s, cfg.node_id, rx_head[s]);
    if (diff16(m.limit, reach) > cfg.window && diff16(m.limit, reach) <= 32768)
      fail(name, $sformatf("CREDIT to %0d: limit %0d is more than the window past the head (at most %0d)",
                           s, m.limit, reach));
    if (m.ack && (diff16(m.base, rx_head[s]) > diff16(reach, rx_head[s])))
      fail(name, $sformatf("ACK to %0d: base %0d, head is from %0d to %0d", s, m.base, rx_head[s], reach));
    if (rx_limit_seen[s] && newer(m.limit, rx_limit[s])) granted_total += diff16(m.limit, rx_limit[s]);
    if (granted_total > longint'(real'(now - rate_from + HISTORY) * cfg.rate_cells()) + cfg.depth + 1)
      fail(name, $sformatf("%0d cells granted over %0d cycles, above RATE %0d and BUCKET_DEPTH %0d", granted_total,
                           now - rate_from, cfg.rate, cfg.depth));
    demand_check(s, m.limit);
    if (!rx_limit_seen[s] || newer(m.limit, rx_limit[s])) rx_limit[s] = m.limit;
    rx_limit_seen[s] = 1;
    if (in_turn) cr_shown_at[s] = shown_at;
  endfunction

  // No grant takes GRANTED - REP_SENT above the backlog taken
  function void demand_check(int s, int limit);
    bit ok = 0;
    if (!rx_limit_seen[s] || !newer(limit, rx_limit[s])) return;
    for (int i = 0; i < rx_status[s].size(); i++)
      if (diff16(limit, rx_status[s][i].sent) <= rx_status[s][i].backlog) ok = 1;
    if (!ok && rx_status[s].size() > 0)
      fail(name, $sformatf("CREDIT to %0d: limit %0d above reported sent %0d plus backlog %0d",
                           s, limit, rx_status[s][$].sent, rx_status[s][$].backlog));
  endfunction

  // ---------------------------------------------------------------------------
  // Words the block takes
  // ---------------------------------------------------------------------------
  function void word_in(int l, flight_t f, bit active);
    msg_t m = decode(f.word);
    count(C_LINK_RECEIVED, l);
    if (f.error) begin
      if (active) count(C_LINK_CHECK_ERROR, l);
      return;
    end
    if (!active) return;
    if (m.kind == T_NONE || m.dst != cfg.node_id || m.src == cfg.node_id) begin
      count(C_LINK_HEADER_ERROR, l);
      return;
    end
    case (m.kind)
      T_DATA: begin
        arrived_at[m.data] = now;
        in_order[m.data]   = rx_up[m.src] && m.seq == rx_head[m.src];
        log_event(m.src, m.seq, 0);
        classify(m);
      end
      T_STATUS: begin
        if (m.init) begin
          if (!cfg.peer_enable[m.src]) return;
          if (rx_up[m.src]) hit("restart_of_up_flow");
          sb.flush(m.src, cfg.node_id);
          empty_window(m.src);
          rx_up[m.src] = 1;
          rx_status[m.src].delete();
          rep_seen[m.src] = 0;
          status_taken(m);
        end else if (!rx_up[m.src] || !cfg.peer_enable[m.src]) begin
          count(C_RX_FLOW_DOWN, m.src);
        end else if (!rx_number_seen[m.src] || newer(m.number, rx_number[m.src])) begin
          status_taken(m);
          rep_sent[m.src] = m.sent;
          rep_seen[m.src] = 1;
          known(m.src, m.sent);
          // every number below the sent count is known to be sent
          log_event(m.src, m.sent, 0);
        end else if (rx_status[m.src].size() > 0 && now - rx_status[m.src][$].at <= 8) begin
          // Link receive passes one STATUS a cycle, taking the links in turn,
          // so an older number taken on another link within a few cycles may
          // have reached the credit scheduler first and been in force.
          status_seen(m);
        end
      end
      T_CREDIT: credit_in(m);
    endcase
  endfunction

  // Numbers below upto are known to be sent from now, which starts their
  // loss timeout
  function void known(int s, int upto);
    int last = rx_head[s];
    if (known_to[s].size() > 0 && newer(known_to[s][$], last)) last = known_to[s][$];
    if (!newer(upto, last)) return;
    known_to[s].push_back(upto);
    known_at[s].push_back(now);
  endfunction

  // A missing number known for less than the loss timeout cannot have been
  // skipped. The block sees arrivals and STATUS a few cycles after the link
  // handshake, so a margin is kept.
  function bit may_be_skipped(int s, int seq);
    for (int i = 0; i < known_to[s].size(); i++)
      if (newer(known_to[s][i], seq)) return now - known_at[s][i] + 8 >= cfg.loss_timeout;
    return 0;
  endfunction

  // Outcome of a DATA arrival by the classification of the specification,
  // against the head the model knows: the block's head is at or past the
  // last delivered cell and moves past a missing number only by a skip.
  function void classify(msg_t m);
    int s = m.src;
    if (!rx_up[s] || !cfg.peer_enable[s]) begin
      count(C_RX_FLOW_DOWN, s);
      return;
    end
    if (diff16(m.seq, rx_head[s]) >= 32768) begin
      count(C_RX_STALE, s);
      return;
    end
    if (stored[s].exists(m.seq)) begin
      // a copy: a duplicate while the first is in the window, stale once it
      // has been chosen for a lane, which takes more than a cycle
      if (now - stored_at[s][m.seq] <= 1) count(C_RX_DUPLICATE, s);
      else begin
        count(C_RX_DUPLICATE, s, 0);
        count(C_RX_STALE, s, 0);
      end
      return;
    end
    if (may_be_skipped(s, m.seq)) begin
      // stored, or stale after a skip; the order of the deliveries tells
      unsure_seq[m.data] = m.seq;
      count(C_RX_STALE, s, 0);
      return;
    end
    stored[s][m.seq]    = m.data;
    stored_at[s][m.seq] = now;
    known(s, add16(m.seq, 1));
  endfunction

  // The window of s is emptied. Its stored cells are dropped, except those
  // already chosen for a lane, which are delivered later, so each counts as
  // a restart drop only once it is clear that it was not delivered.
  function void empty_window(int s);
    int q;
    if (stored[s].first(q))
      do begin
        doomed[stored[s][q]] = 1;
        count(C_RX_RESTART, s, 0);
      end while (stored[s].next(q));
    // an unsure arrival was stale or is dropped now, so both counts stay open
    begin
      payload_list_t unsure = unsure_of(s);
      foreach (unsure[i]) begin
        count(C_RX_RESTART, s, 0);
        unsure_seq.delete(unsure[i]);
      end
    end
    stored[s].delete();
    stored_at[s].delete();
    known_to[s].delete();
    known_at[s].delete();
  endfunction

  function payload_list_t unsure_of(int s);
    payload_list_t found;
    foreach (unsure_seq[data]) if (token_src(data) == s) found.push_back(data);
    return found;
  endfunction

  // A cell left on a lane: the fate of the cells it passes is settled
  function void settle_delivery(int s, int seq, bit [31:0] data);
    if (doomed.exists(data)) begin
      doomed.delete(data);
      cnt[C_RX_RESTART][s]--;
    end
    if (unsure_seq.exists(data)) begin
      unsure_seq.delete(data);
      cnt[C_RX_STALE][s]--;
    end
    if (stored[s].exists(seq) && stored[s][seq] == data) begin
      stored[s].delete(seq);
      stored_at[s].delete(seq);
    end
    begin
      payload_list_t unsure = unsure_of(s);
      foreach (unsure[i])
        if (newer(seq, unsure_seq[unsure[i]])) begin
          unsure_seq.delete(unsure[i]);
          cnt_lo[C_RX_STALE][s]++;
        end
    end
    while (known_to[s].size() > 0 && !newer(known_to[s][0], rx_head[s])) begin
      void'(known_to[s].pop_front());
      void'(known_at[s].pop_front());
    end
  endfunction

  // Once every cell has left: a dropped cell was dropped, and an unsure
  // arrival that never left was stale
  function void settle();
    foreach (doomed[data]) cnt_lo[C_RX_RESTART][token_src(data)]++;
    doomed.delete();
    foreach (unsure_seq[data]) cnt_lo[C_RX_STALE][token_src(data)]++;
    unsure_seq.delete();
  endfunction

  // A missing tail that the sender's STATUS has made known is skipped once
  // the traffic has stopped
  function int lost_tail(int s);
    if (!rx_up[s] || !rep_seen[s] || !newer(rep_sent[s], rx_head[s])) return 0;
    return diff16(rep_sent[s], rx_head[s]);
  endfunction

  function void status_taken(msg_t m);
    status_seen(m);
    rx_number[m.src]      = m.number;
    rx_number_seen[m.src] = 1;
  endfunction

  function void status_seen(msg_t m);
    status_taken_t t;
    t.at      = now;
    t.sent    = m.init ? sb.reachable_head(m.src, cfg.node_id, rx_head[m.src]) : m.sent;
    t.backlog = m.backlog;
    rx_status[m.src].push_back(t);
    while (rx_status[m.src].size() > 1 && now - rx_status[m.src][1].at > HISTORY) void'(rx_status[m.src].pop_front());
  endfunction

  function void credit_in(msg_t m);
    int d = m.src;
    if (trace && (m.ack || m.resync)) note(name, $sformatf("state %0d, takes %s", tx_state[d], msg_text(m)));
    if (last_credit_in_at[d] == now) hit("two_credits_one_source");
    last_credit_in_at[d] = now;
    if (m.resync) hit("resync_taken");
    if (m.resync) return;
    if (m.ack && (tx_state[d] == S_INIT || tx_state[d] == S_WAIT)) begin
      if (tx_state[d] == S_INIT) tx_ack_at[d] = now;
      tx_state[d]    = S_WAIT;
      tx_base[d]     = m.base;
      tx_next[d]     = m.base;
      tx_limit_old[d] = m.limit;
      tx_limit[d]    = m.limit;
      tx_limit_at[d] = now;
      note_sent(d);
      return;
    end
    if ((tx_state[d] == S_WAIT || tx_state[d] == S_UP) && newer(m.limit, tx_limit[d])) begin
      if (tx_state[d] == S_UP && tx_pulsed_to[d] == tx_limit[d] && pulse_due[d] < 0)
        pulse_due[d] = now;
      tx_limit_old[d] = tx_limit[d];
      tx_limit[d]     = m.limit;
      tx_limit_at[d]  = now;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Receive lanes
  // ---------------------------------------------------------------------------
  function void rx_out(int lane, int src, bit eop, bit [31:0] data);
    int seq;
    count(C_RX_DELIVERED, src);
    seq = sb.deliver(src, cfg.node_id, data, eop, name);
    if (seq < 0) return;
    if (seq == 16'hffff) hit("expected_wrap");
    // the head passes a missing number only by skipping it
    if (diff16(seq, rx_head[src]) != 0 && diff16(seq, rx_head[src]) < 32768) begin
      hit("gap_skipped");
      repeat (diff16(seq, rx_head[src])) count(C_RX_LOST, src);
    end
    rx_head[src] = add16(seq, 1);
    settle_delivery(src, seq, data);
    log_event(src, seq, 1);
    if (arrived_at.exists(data)) begin
      int latency = int'(now - arrived_at[data]);
      if (in_order[data]) begin
        rx_latency_cells++;
        if (latency > max_rx_latency) max_rx_latency = latency;
        if (check_latency && latency > 8)
          fail(name, $sformatf("in-order cell %08h of %0d left %0d cycles after its link handshake",
                               data, src, latency));
      end
      arrived_at.delete(data);
      in_order.delete(data);
    end else begin
      fail(name, $sformatf("cell %08h of %0d left before the block took it from a link", data, src));
    end
  endfunction

  function void backlog_in(int d, int cells);
    if ((cells == 0) != (backlog_hist[d][$] == 0)) zero_cross_at[d] = now;
    backlog_hist[d].push_back(cells);
    backlog_hist_at[d].push_back(now);
    while (backlog_hist[d].size() > 1 && now - backlog_hist_at[d][1] > HISTORY) begin
      void'(backlog_hist[d].pop_front());
      void'(backlog_hist_at[d].pop_front());
    end
  endfunction

  // The receiver flow of s goes down with a peer disable or the node going
  // inactive, and its window is flushed
  function void rx_flow_down(int s);
    if (rx_up[s]) begin
      sb.flush(s, cfg.node_id);
      empty_window(s);
    end
    rx_up[s] = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  // Once the traffic has stopped and the fabric is empty, every flow that is
  // up has had all its pulses and every lost cell has been skipped.
  function void check_quiet(bit [31:0] dest_up);
    foreach (tx_state[d])
      if (dest_up[d] && tx_pulsed_to[d] != tx_limit[d])
        fail(name, $sformatf("destination %0d: pulses since up reach %0d, the limit is %0d", d, tx_pulsed_to[d],
                             tx_limit[d]));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Port agent: sample and drive
// -----------------------------------------------------------------------------
function void fab_port::sample();
  bit [31:0] up = vif.dest_up;
  in_reset = !vif.rst_n;

  // transmit lanes
  tx_cycles++;
  if (vif.tx_ready == 2'b11) tx_accept_cycles++;
  for (int l = 0; l < LANES; l++)
    if (vif.tx_valid[l] && vif.tx_ready[l]) begin
      tx_lane_accepts++;
      if (!lane_busy[l]) fail(name, $sformatf("lane %0d handshake with no cell", l));
      lane_busy[l] = 0;
      model.tx_taken(lane_cell[l], up[lane_cell[l].dest], dest_up_prev[lane_cell[l].dest]);
    end

  // credits and destination up; every flow goes down when the node stops
  // being active, so the first fall during a disable marks the stop
  for (int d = 0; d < NN; d++) begin
    if (stopping() && dest_up_prev[d] && !up[d] && (inactive_from < 0 || inactive_from > now)) begin
      inactive_from  = now;
      inactive_until = 64'sd1 << 62;
    end
    if (up[d] != dest_up_prev[d]) begin
      model.dest_up_change(d, up[d]);
      if (!up[d]) credits[d] = 0;
    end
    if (vif.credit[d]) begin
      credit_pulses[d]++;
      model.pulse(d, up[d]);
      if (up[d]) credits[d]++;
    end
  end
  dest_up_prev = up;

  // link transmit
  for (int l = 0; l < num_links; l++)
    if (vif.out_valid[l] && surely_inactive() && (out_since[l] == now || now == inactive_from))
      fail(name, $sformatf("link %0d: word while the node is not active: %s", l, msg_text(decode(vif.out_word[l]))));
  for (int l = 0; l < num_links; l++)
    if (vif.out_valid[l] && vif.out_ready[l]) begin
      model.word_out(l, vif.out_word[l], out_since[l]);
      fabric.send(end_id, l, vif.out_word[l]);
    end

  // link receive
  for (int l = 0; l < num_links; l++)
    if (vif.in_valid[l] && !vif.in_ready[l]) fabric.stalled(end_id, l);
  for (int l = 0; l < num_links; l++)
    if (vif.in_valid[l] && vif.in_ready[l]) begin
      flight_t f;
      in_offered[l] = 0;
      if (!fabric.head(end_id, l, f)) fail(name, $sformatf("link %0d: word taken that was not offered", l));
      else begin
        fabric.taken(end_id, l);
        model.word_in(l, f, active());
      end
    end

  // receive lanes, lane 0 first
  if ($test$plusargs("RX_TRACE"))
    for (int l = 0; l < LANES; l++)
      if (vif.rx_valid[l])
        note(name, $sformatf("lane %0d presents %08h of %0d, ready %0d", l, vif.rx_data[l], vif.rx_src[l], vif.rx_ready[l]));
  for (int l = 0; l < LANES; l++)
    if (vif.rx_valid[l] && vif.rx_ready[l]) begin
      rx_cells++;
      model.rx_out(l, int'(vif.rx_src[l]), vif.rx_eop[l], vif.rx_data[l]);
    end

  model.tx_expire();
  model.status_gaps();
endfunction
