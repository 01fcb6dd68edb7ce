// =============================================================================
// ick_fab_env.svh : port driving and the environment
// =============================================================================

// -----------------------------------------------------------------------------
// Port agent: drive the next cycle
// -----------------------------------------------------------------------------
function void fab_port::drive();
  int eligible [$];
  flight_t f;

  // upstream queues
  foreach (queued[d]) if (d != cfg.node_id) queued[d] += traffic.arrivals(d, queued[d]);

  // scripted cells go out in pairs, both lanes in one cycle
  if (script.size() >= LANES && !lane_busy[0] && !lane_busy[1] && !in_reset)
    for (int l = 0; l < LANES; l++) begin
      int d;
      lane_cell[l] = script.pop_front();
      d = lane_cell[l].dest;
      lane_cell[l].data   = token(cfg.node_id, d, next_index[d]);
      lane_cell[l].credit = credits[d] > 0 && dest_up_prev[d];
      next_index[d]++;
      if (credits[d] > 0) credits[d]--;
      lane_busy[l] = 1;
    end

  // transmit lanes: a cell is loaded only with a credit and held until taken
  for (int l = 0; l < LANES; l++) begin
    if (lane_busy[l] || in_reset || !chance(p_tx_valid)) continue;
    eligible.delete();
    for (int d = 0; d < NN; d++)
      if (queued[d] > 0 && (!use_credits || send_without_credit || (credits[d] > 0 && dest_up_prev[d])))
        eligible.push_back(d);
    if (eligible.size() == 0) continue;
    begin
      int d = eligible[$urandom_range(eligible.size() - 1)];
      if (hot_dest >= 0 && queued[hot_dest] > 0 && (credits[hot_dest] > 0 || !use_credits)) d = hot_dest;
      lane_cell[l].dest   = d;
      lane_cell[l].eop    = $urandom_range(1);
      lane_cell[l].data   = token(cfg.node_id, d, next_index[d]);
      lane_cell[l].credit = credits[d] > 0 && dest_up_prev[d];
      next_index[d]++;
      if (credits[d] > 0) credits[d]--;
      queued[d]--;
      lane_busy[l] = 1;
    end
  end
  for (int l = 0; l < LANES; l++) begin
    vif.tx_valid[l] <= lane_busy[l];
    vif.tx_dest[l]  <= lane_busy[l] ? 5'(lane_cell[l].dest) : 5'd0;
    vif.tx_eop[l]   <= lane_busy[l] ? lane_cell[l].eop : 1'b0;
    vif.tx_data[l]  <= lane_busy[l] ? lane_cell[l].data : 32'd0;
  end

  // backlog reports, one changed destination a cycle
  vif.backlog_valid <= 0;
  if (!hold_backlog && !in_reset)
    for (int k = 0; k < NN; k++) begin
      int d = (backlog_pointer + k) % NN;
      if (d != cfg.node_id && backlog_of(d) != reported[d]) begin
        reported[d] = backlog_of(d);
        vif.backlog_valid <= 1;
        vif.backlog_dest  <= 5'(d);
        vif.backlog_cells <= 16'(reported[d]);
        model.backlog_in(d, reported[d]);
        backlog_pointer = (d + 1) % NN;
        break;
      end
    end

  // links; a link taken down loses what is on its way to it
  for (int l = 0; l < num_links; l++) begin
    bit held = in_held();
    if (fabric.link_ok[end_id][l] != link_up[l]) fabric.set_link(end_id, l, link_up[l]);
    vif.link_up[l]   <= link_up[l];
    vif.out_ready[l] <= link_up[l] && chance(p_link_ready);
    // a word held back waits as behind a link that is not ready
    if (held && !in_offered[l] && fabric.head(end_id, l, f)) fabric.stalled(end_id, l);
    // a word once offered is held until taken, however late it gets
    if (link_up[l] && (in_offered[l] || (!held && fabric.expire(end_id, l))) && fabric.head(end_id, l, f)) begin
      in_offered[l] = 1;
      vif.in_valid[l] <= 1;
      vif.in_word[l]  <= f.word;
      vif.in_error[l] <= f.error;
    end else begin
      in_offered[l]   = 0;
      vif.in_valid[l] <= 0;
      vif.in_word[l]  <= '0;
      vif.in_error[l] <= 0;
    end
  end

  // consumer; one that takes its lanes together draws once for both, and
  // otherwise lane 1 is ready only with lane 0, as the receive lane rule asks
  if (rx_together) begin
    bit ready = !rx_stall && chance(p_rx_ready);
    for (int l = 0; l < LANES; l++) vif.rx_ready[l] <= ready;
  end else begin
    bit ready0 = !rx_stall && chance(p_rx_ready);
    vif.rx_ready[0] <= ready0;
    for (int l = 1; l < LANES; l++) vif.rx_ready[l] <= ready0 && chance(p_rx_ready);
  end
endfunction

// A word withdrawn from a usable link was held when the node stopped being
// active. Every such word goes in the same cycle, and none is counted.
function void fab_port::discarded(int l, word_t w);
  msg_t m = decode(w);
  if (link_usable(l) && stopping()) begin
    if (stopped_at >= 0 && stopped_at != now)
      fail(name, $sformatf("link %0d: word withdrawn at %0d, the other held words at %0d: %s", l, now, stopped_at,
                           msg_text(m)));
    stopped_at = now;
    model.word_withdrawn(l, m);
    return;
  end
  if (link_usable(l))
    fail(name, $sformatf("link %0d: word withdrawn while the link was usable: %s", l, msg_text(m)));
  model.count(C_LINK_DISCARDED, l);
  if (m.kind == T_DATA) begin
    model.word_out_discarded(l, m, out_since[l]);
    sb.add(m);
    sb.fabric_lost(m.data);
  end
endfunction

// -----------------------------------------------------------------------------
// Environment
// -----------------------------------------------------------------------------
// Blocks under test take the endpoints from 0, behavioural peers the ones
// after. Every object is stepped once per core cycle: the blocks' ports are
// sampled, the peers run, and the blocks' inputs are driven.
class fab_env;
  fab_scoreboard       sb;
  fab_fabric           fabric;
  fab_port             ports  [$];
  fab_model            models [$];
  fab_node             peers  [$];
  fab_cfg              cfgs   [$];
  virtual ick_fab_if   vifs   [$];
  int                  window;
  int                  reset_cycles;
  bit                  running;

  function new(int window);
    this.window  = window;
    sb           = new();
    fabric       = new(sb);
    reset_cycles = 8;
    running      = 0;
  endfunction

  function fab_port add_dut(virtual ick_fab_if vif, int node_id);
    int e = ports.size();
    fab_cfg c = new(node_id, window);
    fab_port p = new(vif, $sformatf("dut%0d", node_id), c, fabric, sb, e);
    fab_model m = new($sformatf("model%0d", node_id), c, sb);
    p.model = m;
    ports.push_back(p);
    models.push_back(m);
    cfgs.push_back(c);
    vifs.push_back(vif);
    fabric.attach(node_id, e);
    return p;
  endfunction

  function fab_node add_peer(int node_id);
    int e = MAX_ENDS - 1 - peers.size();
    fab_cfg c = new(node_id, window);
    fab_node n = new($sformatf("peer%0d", node_id), c, fabric, sb, e);
    if (peers.size() >= MAX_ENDS - ports.size()) $fatal(1, "too many endpoints");
    peers.push_back(n);
    fabric.attach(node_id, e);
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------
  // Ports are sampled at the falling edge, where every output register and
  // every input driven at the last rising edge is settled, so the handshakes
  // of the next rising edge are known without a race between simulators.
  // Inputs are driven at the rising edge with nonblocking assignments.
  task run();
    running = 1;
    fork
      forever begin
        @(negedge vifs[0].clk);
        now++;
        foreach (ports[i]) begin
          for (int l = 0; l < num_links; l++) begin
            // a word that vanished without a handshake was discarded by a link going down
            if (ports[i].vif.rst_n !== 1'b1) ports[i].out_shown[l] = 0;
            if (ports[i].out_shown[l] && ports[i].vif.out_valid[l] !== 1'b1)
              ports[i].discarded(l, ports[i].out_last[l]);
            if (ports[i].vif.out_valid[l] !== 1'b1) ports[i].out_shown[l] = 0;
            else if (!ports[i].out_shown[l] || ports[i].vif.out_word[l] != ports[i].out_last[l]) begin
              if (ports[i].out_shown[l] && ports[i].link_usable(l))
                fail(ports[i].name, $sformatf("link %0d: %s replaced without a handshake by %s", l,
                                              msg_text(decode(ports[i].out_last[l])),
                                              msg_text(decode(ports[i].vif.out_word[l]))));
              ports[i].out_since[l] = now;
              ports[i].out_shown[l] = 1;
              ports[i].out_last[l]  = ports[i].vif.out_word[l];
            end
          end
          ports[i].sample();
          for (int l = 0; l < num_links; l++)
            if (ports[i].vif.out_valid[l] && ports[i].vif.out_ready[l]) ports[i].out_shown[l] = 0;
        end
        @(posedge vifs[0].clk);
        foreach (peers[i]) peers[i].step();
        foreach (ports[i]) ports[i].drive();
      end
    join_none
  endtask

  task cycles(int n);
    repeat (n) @(posedge vifs[0].clk);
    #0;
  endtask

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  task reset_all();
    foreach (ports[i]) begin
      ports[i].vif.rst_n   <= 0;
      ports[i].vif.presetn <= 0;
      ports[i].apb.idle();
      ports[i].vif.tx_valid <= 0;
      ports[i].vif.backlog_valid <= 0;
      ports[i].vif.in_valid <= 0;
      ports[i].vif.out_ready <= 0;
      ports[i].vif.rx_ready <= 0;
      ports[i].vif.link_up <= '1;
      ports[i].vif.in_word <= '0;
      ports[i].vif.in_error <= 0;
      ports[i].vif.tx_dest <= '0;
      ports[i].vif.tx_data <= '0;
      ports[i].vif.tx_eop <= '0;
      ports[i].vif.backlog_dest <= '0;
      ports[i].vif.backlog_cells <= '0;
    end
    if (ports.size() == 0) begin
      cycles(reset_cycles);
      return;
    end
    repeat (reset_cycles) @(posedge vifs[0].pclk);
    foreach (ports[i]) begin
      ports[i].vif.rst_n   <= 1;
      ports[i].vif.presetn <= 1;
    end
    cycles(2);
  endtask

  // Core reset of one block: its flows restart, and every cell to or from it
  // may be dropped
  task reset_dut(int i, int n = 8);
    fab_port p = ports[i];
    p.vif.rst_n <= 0;
    cycles(1);
    sb.flush_node(p.cfg.node_id);
    models[i].reset();
    p.clear_upstream();
    p.active_from   = -1;
    p.stop_from     = -1;
    p.inactive_from = -1;
    cycles(n);
    models[i].reset();
    p.vif.rst_n <= 1;
    cycles(2);
  endtask

  // ---------------------------------------------------------------------------
  // Configuration of a block through APB
  // ---------------------------------------------------------------------------
  task configure(int i, bit enable = 1);
    fab_port p = ports[i];
    fab_cfg  c = p.cfg;
    p.apb.write(R_NODE_CONTROL, 0);
    p.apb.write(R_NODE_ID, c.node_id);
    p.apb.write(R_QUIET_TIME, c.quiet);
    p.apb.write(R_LOSS_TIMEOUT, c.loss_timeout);
    p.apb.write(R_REFRESH_PERIOD, c.refresh);
    p.apb.write(R_STATUS_STEP, c.status_step);
    p.apb.write(R_QUANTUM, c.quantum);
    p.apb.write(R_RATE, c.rate);
    p.apb.write(R_BUCKET_DEPTH, c.depth);
    p.apb.write(R_PEER_ENABLE, c.peer_enable);
    p.apb.write(R_LINK_ENABLE, c.link_enable);
    for (int s = 0; s < NN; s++) if (c.weight[s] != 1) p.apb.write(R_WEIGHT + 4 * s, c.weight[s]);
    if (enable) enable_dut(i);
  endtask

  // The enable acts two cycles after the write is served, which is between
  // the start and the end of the transfer, and the node is active a quiet
  // time later.
  task enable_dut(int i);
    fab_port p = ports[i];
    p.apb.write(R_NODE_CONTROL, 1);
    p.active_from = now + p.cfg.quiet + 4;
    p.hold_from   = p.apb.started_at + p.cfg.quiet - 8;
    p.hold_until  = p.active_from;
    if (p.inactive_from >= 0) p.inactive_until = p.apb.started_at + p.cfg.quiet;
  endtask

  // The block drops every word it holds for its links. Its receiver flows go
  // down with their windows, while the peers deliver what it sent before.
  task disable_dut(int i);
    fab_port p = ports[i];
    hold_links(i);
    models[i].stop_pending = 1;
    p.stopped_at    = -1;
    p.inactive_from = -1;
    p.stop_from     = now;
    p.stop_until    = 64'sd1 << 62;
    p.apb.write(R_NODE_CONTROL, 0);
    p.stop_until = now + 2;
    if (p.inactive_from < 0 || p.inactive_from > now + 3) p.inactive_from = now + 3;
    p.inactive_until = 64'sd1 << 62;
    cycles(3);
    p.active_from = -1;
    models[i].node_stopped(p.stopped_at);
    p.stop_from = -1;
    for (int s = 0; s < NN; s++) begin
      sb.flush(s, p.cfg.node_id);
      models[i].rx_flow_down(s);
    end
    p.hold_until = now;
  endtask

  // A disabled block takes another number. Words still on their way to the
  // old one are dropped by it or lost, and the peers take up the new one.
  task renumber_dut(int i, int id);
    fab_port p = ports[i];
    int old = p.cfg.node_id;
    p.apb.write(R_NODE_ID, id);
    fabric.detach_node(old);
    fabric.attach(id, p.end_id);
    for (int s = 0; s < NN; s++) sb.flush(s, old);
    models[i].renumber(id);
    p.cfg.node_id = id;
    p.traffic.mode[id] = U_OFF;
    p.queued[id]       = 0;
    foreach (peers[k]) begin
      peers[k].traffic.mode[old] = U_OFF;
      peers[k].queued[old]       = 0;
      peers[k].cfg.peer_enable[id] = 1;
    end
  endtask

  // No link word is offered to a block from here until hold_until is set,
  // so words taken before the hold have left its link FIFOs before a
  // configuration write can be served
  task hold_links(int i);
    ports[i].hold_from  = now;
    ports[i].hold_until = 64'sd1 << 62;
    cycles(8);
  endtask

  // A live change of the link enables
  // A link being disabled may drop its word as soon as the write is served,
  // before the transfer ends, so the mask is taken first.
  task set_link_enable(int i, bit [3:0] mask);
    bit [3:0] keep = ports[i].cfg.link_enable & mask;
    ports[i].cfg.link_enable = keep;
    ports[i].apb.write(R_LINK_ENABLE, mask);
    ports[i].cfg.link_enable = mask;
  endtask

  // A live change of the peer mask
  task set_peer_enable(int i, bit [31:0] mask);
    fab_port p = ports[i];
    bit [31:0] was = p.cfg.peer_enable;
    hold_links(i);
    p.apb.write(R_PEER_ENABLE, mask);
    cycles(3);
    for (int s = 0; s < NN; s++)
      if (was[s] && !mask[s]) begin
        models[i].rx_flow_down(s);
        sb.flush(s, p.cfg.node_id);
        sb.flush(p.cfg.node_id, s);
      end
    p.cfg.peer_enable = mask;
    p.hold_until = now;
  endtask

  // ---------------------------------------------------------------------------
  // Waits
  // ---------------------------------------------------------------------------
  function bit all_up();
    foreach (ports[i])
      foreach (peers[k])
        if (ports[i].cfg.peer_enable[peers[k].node_id()] && !ports[i].dest_up_prev[peers[k].node_id()]) return 0;
    foreach (ports[i])
      foreach (ports[j])
        if (i != j && !ports[i].dest_up_prev[ports[j].cfg.node_id]) return 0;
    foreach (peers[k])
      foreach (ports[i])
        if (peers[k].tx_state[ports[i].cfg.node_id] != S_UP) return 0;
    return 1;
  endfunction

  task wait_up(string where, int limit);
    longint from = now;
    while (!all_up()) begin
      if (now - from > limit) begin
        fail(where, $sformatf("flows not up %0d cycles after the start", limit));
        return;
      end
      cycles(1);
    end
  endtask

  // The sources stop and drop the cells they still hold
  function void traffic_off();
    foreach (ports[i]) begin
      ports[i].traffic.set_all(U_OFF, 0.0, ports[i].cfg.node_id);
      foreach (ports[i].queued[d]) ports[i].queued[d] = 0;
    end
    foreach (peers[k]) begin
      peers[k].traffic.set_all(U_OFF, 0.0, peers[k].node_id());
      foreach (peers[k].queued[d]) peers[k].queued[d] = 0;
    end
  endfunction

  function bit drained(bit tell = 0);
    foreach (ports[i]) begin
      bit busy = 0;
      foreach (ports[i].lane_busy[l]) if (ports[i].lane_busy[l]) busy = 1;
      foreach (ports[i].queued[d]) if (ports[i].queued[d] > 0 && ports[i].dest_up_prev[d]) busy = 1;
      if (ports[i].vif.out_valid != 0 || ports[i].vif.rx_valid != 0) busy = 1;
      if (busy) begin
        if (tell) note(ports[i].name, $sformatf("lanes %b, link valid %b, receive valid %b", ports[i].lane_busy[0],
                                                ports[i].vif.out_valid, ports[i].vif.rx_valid));
        return 0;
      end
    end
    foreach (peers[k])
      if (!peers[k].idle()) begin
        if (tell)
          foreach (peers[k].queued[d])
            if (peers[k].queued[d] > 0)
              note(peers[k].name, $sformatf("%0d cells queued for %0d, flow state %0d, limit %0d sent %0d", peers[k].queued[d],
                                            d, peers[k].tx_state[d], peers[k].tx_limit[d], peers[k].tx_sent[d]));
        return 0;
      end
    if (!fabric.idle()) begin
      if (tell)
        foreach (fabric.queue[e, l])
          if (fabric.queue[e][l].size() > 0 && fabric.queue[e][l][0].word[1:0] == 2'(T_DATA))
            note("drain", $sformatf("%0d words in the fabric for endpoint %0d link %0d, first due at %0d: %s",
                                    fabric.queue[e][l].size(), e, l, fabric.queue[e][l][0].due,
                                    msg_text(decode(fabric.queue[e][l][0].word))));
      return 0;
    end
    foreach (sb.pending[s, d])
      if (sb.open_cells(s, d) > 0) begin
        if (tell) note("drain", $sformatf("flow %0d->%0d has %0d open cells", s, d, sb.open_cells(s, d)));
        return 0;
      end
    return 1;
  endfunction

  // Stop the sources and wait until every cell has arrived, then long enough
  // for a lost tail to be skipped and for the last pulses
  task drain(string where, int limit);
    longint from = now;
    int settle = 0;
    foreach (ports[i]) if (ports[i].cfg.loss_timeout + ports[i].cfg.refresh > settle)
      settle = ports[i].cfg.loss_timeout + ports[i].cfg.refresh;
    traffic_off();
    foreach (ports[i]) begin
      ports[i].rx_stall   = 0;
      ports[i].p_rx_ready = 1.0;
    end
    while (!drained()) begin
      if (now - from > limit) begin
        fail(where, $sformatf("not drained %0d cycles after the traffic stopped", limit));
        void'(drained(1));
        foreach (peers[k])
          foreach (ports[i])
            note(peers[k].name, $sformatf("to %0d: state %0d sent %0d limit %0d queued %0d; from it: up %0d expected %0d granted %0d",
                                          ports[i].cfg.node_id, peers[k].tx_state[ports[i].cfg.node_id],
                                          peers[k].tx_sent[ports[i].cfg.node_id], peers[k].tx_limit[ports[i].cfg.node_id],
                                          peers[k].queued[ports[i].cfg.node_id], peers[k].rx_up[ports[i].cfg.node_id],
                                          peers[k].rx_expected[ports[i].cfg.node_id], peers[k].rx_granted[ports[i].cfg.node_id]));
        break;
      end
      cycles(1);
    end
    cycles(2 * settle + 16);
    foreach (models[i]) models[i].settle();
  endtask

  // ---------------------------------------------------------------------------
  // Checks through APB
  // ---------------------------------------------------------------------------
  // A counter read while traffic runs is sampled at one cycle inside the
  // transfer, so it must lie between the model's counts at its two ends.
  task check_counter(int i, counter_t c, int index, input longint want = -1);
    bit [31:0] v;
    longint lo = models[i].cnt_lo[c][index];
    longint hi;
    ports[i].apb.read(counter_addr(c, index), v);
    hi = models[i].cnt[c][index];
    // a cell is counted at its lane handshake, and seen on a link later
    if (c == C_TX_SENT) hi = models[i].taken[index];
    // a cell that has not shown on a link yet may still be dropped
    if (c == C_TX_NO_CREDIT || c == C_TX_FLOW_DOWN) hi += models[i].tx_wait[index].size();
    // a clearing write dropped the count of one cycle inside its transfer
    lo -= models[i].clr_hi[c][index];
    hi -= models[i].clr_lo[c][index];
    if (want >= 0) begin
      lo = want;
      hi = want;
    end
    if ($test$plusargs("COUNTER_TRACE") && v != 0)
      note(ports[i].name, $sformatf("%s[%0d] reads %0d, model %0d to %0d", c.name(), index, v, lo, hi));
    if (longint'(v) < (lo & 32'hffffffff) || longint'(v) > (hi & 32'hffffffff))
      fail(ports[i].name, $sformatf("%s[%0d] reads %0d, model %0d to %0d", c.name(), index, v, lo, hi));
  endtask

  // Once the traffic has stopped every missing number has been skipped, so
  // RX_LOST is exact. The scoreboard bounds it from the cells the fabric
  // lost, which a restart may have dropped before they were skipped.
  task check_lost(int i, int s);
    int self = ports[i].cfg.node_id;
    longint want = models[i].cnt[C_RX_LOST][s] + models[i].lost_tail(s);
    longint lo = sb.lost[s][self] - models[i].lost_base[s] + sb.tail_lost(s, self);
    longint hi = lo + sb.lost_maybe[s][self] - models[i].maybe_base[s] + sb.tail_lost(s, self, 1);
    if (want < lo || want > hi)
      fail(ports[i].name, $sformatf("model RX_LOST[%0d] of %0d outside the cells the fabric lost, %0d to %0d", s, want,
                                    lo, hi));
    check_counter(i, C_RX_LOST, s, want);
  endtask

  // Nodes that a block exchanges flows with
  function void others(int i, ref int ids[$]);
    ids.delete();
    foreach (peers[k]) ids.push_back(peers[k].node_id());
    foreach (ports[j]) if (j != i) ids.push_back(ports[j].cfg.node_id);
  endfunction

  // With live set the traffic still runs, and RX_LOST, which the model
  // learns only when a later cell leaves, is not read.
  task check_counters(int i, bit live = 0);
    int ids [$];
    for (int k = 0; k < num_links; k++) begin
      check_counter(i, C_LINK_SENT, k);
      check_counter(i, C_LINK_RECEIVED, k);
      check_counter(i, C_LINK_CHECK_ERROR, k);
      check_counter(i, C_LINK_HEADER_ERROR, k);
    end
    others(i, ids);
    foreach (ids[k]) begin
      int n = ids[k];
      check_counter(i, C_TX_SENT, n);
      check_counter(i, C_TX_NO_CREDIT, n);
      check_counter(i, C_TX_FLOW_DOWN, n);
      check_counter(i, C_RX_DELIVERED, n);
      if (!live) check_lost(i, n);
      check_counter(i, C_RX_STALE, n);
      check_counter(i, C_RX_DUPLICATE, n);
      check_counter(i, C_RX_OUT_OF_WINDOW, n, 0);
      check_counter(i, C_RX_FLOW_DOWN, n);
      check_counter(i, C_RX_RESTART, n);
    end
  endtask

  task clear_counter(int i, counter_t c, int index);
    longint lo = models[i].cnt_lo[c][index];
    ports[i].apb.write(counter_addr(c, index), 32'h1);
    models[i].clr_lo[c][index] = lo;
    models[i].clr_hi[c][index] = (c == C_TX_SENT) ? models[i].taken[index] : models[i].cnt[c][index];
  endtask

  // Status registers once the traffic has stopped
  task check_status(int i);
    bit [31:0] v;
    bit [31:0] flow_up = 0;
    ports[i].apb.read(R_STATUS, v);
    if (v != 32'h3) fail(ports[i].name, $sformatf("STATUS reads %08h with the node enabled and active", v));
    ports[i].apb.read(R_RX_FLOW_UP, v);
    for (int s = 0; s < NN; s++) flow_up[s] = models[i].rx_up[s];
    if (v != flow_up) fail(ports[i].name, $sformatf("RX_FLOW_UP reads %08h, model %08h", v, flow_up));
    for (int w = 0; w < (num_nodes + 15) / 16; w++) begin
      ports[i].apb.read(R_TX_FLOW_STATE + 4 * w, v);
      for (int k = 0; k < 16; k++) begin
        int d = 16 * w + k;
        if ((v[2*k +: 2] == 2'(S_UP)) != ports[i].dest_up_prev[d])
          fail(ports[i].name, $sformatf("TX_FLOW_STATE of %0d is %0d, m_dest_up %0d", d, v[2*k +: 2],
                                        ports[i].dest_up_prev[d]));
      end
    end
    ports[i].apb.read(R_LINK_UP, v);
    for (int l = 0; l < num_links; l++)
      if (v[l] != ports[i].link_up[l]) fail(ports[i].name, $sformatf("LINK_UP reads %08h", v));
  endtask

  task set_rate(int i, int rate);
    ports[i].apb.write(R_RATE, rate);
    cycles(4);
    ports[i].cfg.rate = rate;
    models[i].rate_changed();
  endtask

  // ---------------------------------------------------------------------------
  // End of a test
  // ---------------------------------------------------------------------------
  function void finish_checks(string where);
    sb.check_drained(where);
    foreach (models[i]) models[i].check_quiet(ports[i].dest_up_prev);
    foreach (peers[k])
      for (int s = 0; s < NN; s++)
        if (peers[k].out_of_window[s] > 0)
          fail(where, $sformatf("peer %0d: %0d OUT_OF_WINDOW arrivals from %0d", peers[k].node_id(),
                                peers[k].out_of_window[s], s));
  endfunction

  function void flow_table();
    foreach (sb.sent[s, d])
      if (sb.sent[s][d] > 0)
        $display("flow %0d->%0d sent %0d delivered %0d lost %0d flushed %0d open %0d", s, d, sb.sent[s][d],
                 sb.delivered[s][d], sb.lost[s][d], sb.flushed[s][d], sb.open_cells(s, d));
  endfunction

  function void summary();
    $display("cells sent %0d delivered %0d, fabric lost %0d (errors %0d), control lost %0d repeated %0d",
             sb.total_sent(), sb.total_delivered(), fabric.data_lost, fabric.data_errors, fabric.ctrl_lost,
             fabric.ctrl_repeated);
    $display("words late %0d, with no node %0d, lost at a link down %0d", fabric.words_late,
             fabric.words_unroutable, fabric.link_down_lost);
    foreach (models[i]) begin
      $display("%s: tx latency max %0d, in-order rx latency max %0d over %0d cells, STATUS %0d, CREDIT %0d",
               models[i].name, models[i].max_tx_latency, models[i].max_rx_latency, models[i].rx_latency_cells,
               models[i].status_msgs, models[i].credit_msgs);
      foreach (models[i].hits[what]) $display("COVER %s %s %0d", models[i].name, what, models[i].hits[what]);
    end
  endfunction
endclass
