// =============================================================================
// ick_fab_tests.svh : tests selected by +TEST
// =============================================================================

class fab_tests;
  fab_env   env;
  fab_port  dut;
  fab_model model;
  int       self;
  int       base_quiet;
  string    name;

  function new(fab_env env);
    this.env   = env;
    dut        = env.ports[0];
    model      = env.models[0];
    self       = dut.cfg.node_id;
    // more than twice the fabric's maximum delay of 120 cycles
    base_quiet = 260;
  endfunction

  // ---------------------------------------------------------------------------
  // Set-up
  // ---------------------------------------------------------------------------
  // Peers take the node numbers after the block's own. Their quiet time is a
  // little longer than the block's, so their first INIT finds it active.
  function void set_times(fab_cfg c, int quiet, int timeout, int refresh);
    c.quiet        = quiet;
    c.loss_timeout = timeout;
    c.refresh      = refresh;
  endfunction

  function fab_node peer(int k);
    return env.peers[k];
  endfunction

  function int peer_id(int k);
    return env.peers[k].node_id();
  endfunction

  // Every node enables exactly the nodes that exist.
  task start(int num_peers, int timeout = 200, int refresh = 400);
    bit [31:0] present = 0;
    if (num_peers > num_nodes - 1) num_peers = num_nodes - 1;
    // the throughput targets assume a fabric that loses nothing
    if ($test$plusargs("NO_DISCARD")) env.fabric.queue_grace = 100000;
    foreach (env.cfgs[i]) begin
      set_times(env.cfgs[i], base_quiet, timeout, refresh);
      present[env.cfgs[i].node_id] = 1;
    end
    for (int k = 0; k < num_peers; k++) begin
      fab_node n = env.add_peer((self + 1 + k) % num_nodes);
      set_times(n.cfg, base_quiet + 40, timeout, refresh);
      n.cfg.enable = 0;
      present[n.node_id()] = 1;
    end
    foreach (env.cfgs[i]) env.cfgs[i].peer_enable = present;
    foreach (env.peers[k]) begin
      env.peers[k].cfg.peer_enable = present;
      env.peers[k].reset();
    end
    // with fewer links than lanes and control messages, a cell can find
    // every link register busy, and only then is its placement late
    if (num_links < MAX_LINKS)
      foreach (env.models[i]) begin
        env.models[i].check_tx_latency = 0;
        env.models[i].expire_after     = 64;
      end
    env.reset_all();
    foreach (env.ports[i]) env.configure(i);
    foreach (env.peers[k]) env.peers[k].cfg.enable = 1;
    env.wait_up(name, up_limit(refresh));
  endtask

  // A sender flow's quiet timer may still hold the reset value of
  // QUIET_TIME (4096) from the reset, so the first start allows for it.
  function int up_limit(int refresh);
    return 4096 + 4 * base_quiet + 2 * refresh + 400;
  endfunction

  task finish(int drain_limit = 20000, bit counters = 1, bit clean = 1);
    env.drain(name, drain_limit);
    env.finish_checks(name);
    foreach (env.ports[i]) begin
      bit [31:0] v;
      if (counters) env.check_counters(i);
      env.check_status(i);
      env.ports[i].apb.read(R_ERROR, v);
      if (clean && v[1:0] != 0) fail(env.ports[i].name, $sformatf("sticky errors %08h", v));
    end
  endtask

  function void traffic_to_dut(upstream_mode_t m, real load);
    foreach (env.peers[k]) begin
      env.peers[k].traffic.mode[self] = m;
      env.peers[k].traffic.load[self] = load;
    end
  endfunction

  function void traffic_from_dut(upstream_mode_t m, real load);
    foreach (env.peers[k]) begin
      dut.traffic.mode[peer_id(k)] = m;
      dut.traffic.load[peer_id(k)] = load;
    end
  endfunction

  function void check(bit ok, string text);
    if (!ok) fail(name, text);
  endfunction

  function void figure(string what, real value, string unit, string target);
    $display("FIGURE %s %s = %0.4f %s (target %s)", name, what, value, unit, target);
  endfunction

  task read_reg(int addr, output bit [31:0] v, input int i = 0);
    env.ports[i].apb.read(addr, v);
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  task run(string test_name);
    name = test_name;
    env.run();
    case (test_name)
      "fab_env_selftest":         t_env_selftest();
      "fab_smoke":                t_smoke();
      "fab_random":               t_random();
      "fab_system":               t_system();
      "fab_system_reset":         t_system_reset();
      "fab_tx_full_rate":         t_tx_full_rate();
      "fab_rx_rate":              t_rx_rate();
      "fab_latency":              t_latency();
      "fab_credit_shares":        t_credit_shares();
      "fab_rate_accuracy":        t_rate_accuracy();
      "fab_single_flow":          t_single_flow();
      "fab_no_window_drop":       t_no_window_drop();
      "fab_loss_recovery":        t_loss_recovery();
      "fab_control_loss":         t_control_loss();
      "fab_link_down":            t_link_down();
      "fab_peer_reset":           t_peer_reset();
      "fab_peer_disable":         t_peer_disable();
      "fab_restart_stale_credit": t_restart_stale_credit();
      "fab_late_sprayed_cells":   t_late_sprayed_cells();
      "fab_status_reorder":       t_status_reorder();
      "fab_stale_ack_after_reset": t_stale_ack_after_reset();
      "fab_two_cells_one_credit": t_two_cells_one_credit();
      "fab_two_credits_one_cycle": t_two_credits_one_cycle();
      "fab_head_at_skip":         t_head_at_skip();
      "fab_same_bank_arrivals":   t_same_bank_arrivals();
      "fab_flush_at_release":     t_flush_at_release();
      "fab_count_wrap":           t_count_wrap();
      "fab_restart_with_window":  t_restart_with_window();
      "fab_restart_stalled_consumer": t_restart_stalled_consumer();
      "fab_stalled_consumer":     t_stalled_consumer();
      "fab_reset_full_windows":   t_reset_full_windows();
      "fab_apb_reset":            t_apb_reset();
      "fab_first_access":         t_first_access();
      "fab_register_map":         t_register_map();
      "fab_header_errors":        t_header_errors();
      "fab_status_step":          t_status_step();
      "fab_disable_held":         t_disable_held();
      "fab_disable_renumber":     t_disable_renumber();
      "fab_disable_in_traffic":   t_disable_in_traffic();
      "fab_system_disable":       t_system_disable();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    env.summary();
    if ($test$plusargs("FLOWS")) env.flow_table();
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s: %0d errors", test_name, errors);
  endtask

  // ---------------------------------------------------------------------------
  // Environment self-test: peers only, through the lossy fabric
  // ---------------------------------------------------------------------------
  task t_env_selftest();
    longint from;
    for (int k = 0; k < 4; k++) begin
      fab_node n = env.add_peer(10 + k);
      set_times(n.cfg, 150, 200, 300);
      n.cfg.peer_enable = 32'h3c00;
    end
    env.fabric.p_loss        = 0.01;
    env.fabric.p_error       = 0.005;
    env.fabric.p_loss_ctrl   = 0.01;
    env.fabric.p_repeat_ctrl = 0.05;
    env.reset_all();
    foreach (env.peers[k]) begin
      env.peers[k].traffic.set_all(U_BERNOULLI, 0.0, env.peers[k].node_id());
      for (int j = 0; j < 4; j++)
        if (j != k) begin
          env.peers[k].traffic.mode[10 + j] = U_BERNOULLI;
          env.peers[k].traffic.load[10 + j] = 0.2;
        end
    end
    env.cycles(6000);
    env.peers[1].reset();
    env.sb.flush_node(11);
    env.cycles(3000);
    env.drain(name, 20000);
    env.sb.check_drained(name);
    foreach (env.peers[k])
      for (int s = 10; s < 14; s++)
        if (s != env.peers[k].node_id() && k != 1)
          begin
            int d = env.peers[k].node_id();
            longint lo = env.sb.lost[s][d] + env.sb.tail_lost(s, d);
            longint hi = lo + env.sb.lost_maybe[s][d] + env.sb.tail_lost(s, d, 1);
            check(env.peers[k].lost[s] >= lo && env.peers[k].lost[s] <= hi,
                  $sformatf("peer %0d: LOST from %0d is %0d, scoreboard %0d to %0d", d, s, env.peers[k].lost[s], lo, hi));
          end
    check(env.sb.total_delivered() > 10000, "too few cells delivered");
  endtask

  // ---------------------------------------------------------------------------
  // Smoke and random
  // ---------------------------------------------------------------------------
  task t_smoke();
    start(4);
    traffic_to_dut(U_BERNOULLI, 0.2);
    traffic_from_dut(U_BERNOULLI, 0.2);
    env.cycles(2000);
    env.check_counters(0, 1);
    env.clear_counter(0, C_LINK_RECEIVED, 1);
    env.clear_counter(0, C_RX_DELIVERED, peer_id(0));
    env.clear_counter(0, C_TX_SENT, peer_id(1));
    env.cycles(2000);
    finish();
  endtask

  task t_random();
    start(8);
    env.fabric.p_loss        = 0.005;
    env.fabric.p_error       = 0.005;
    env.fabric.p_loss_ctrl   = 0.01;
    env.fabric.p_repeat_ctrl = 0.05;
    dut.p_rx_ready   = 0.8;
    dut.p_link_ready = 0.9;
    model.check_tx_latency = 0;
    model.expire_after     = 64;
    dut.p_tx_valid   = 0.9;
    traffic_to_dut(U_ONOFF, 0.5);
    traffic_from_dut(U_ONOFF, 0.4);
    env.cycles(4000);
    env.check_counters(0, 1);
    env.cycles(4000);
    env.fabric.p_loss      = 0.0;
    env.fabric.p_error     = 0.0;
    env.fabric.p_loss_ctrl = 0.0;
    finish();
    no_window_errors();
  endtask

  task no_window_errors();
    bit [31:0] v;
    foreach (env.ports[i]) begin
      env.ports[i].apb.read(R_ERROR, v);
      check(v[0] == 0, $sformatf("%s: sticky OUT_OF_WINDOW set", env.ports[i].name));
      for (int s = 0; s < num_nodes; s++) env.check_counter(i, C_RX_OUT_OF_WINDOW, s, 0);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Four blocks through the fabric
  // ---------------------------------------------------------------------------
  // The four blocks enable one another and start their flows
  task start_system();
    if (env.ports.size() < 4) $fatal(1, "%s needs NUM_DUTS=4", name);
    foreach (env.cfgs[i]) begin
      set_times(env.cfgs[i], base_quiet, 200, 400);
      env.cfgs[i].peer_enable = 32'hf << self;
    end
    env.reset_all();
    foreach (env.ports[i]) env.configure(i);
    env.wait_up(name, up_limit(400));
  endtask

  task t_system();
    env.fabric.p_loss        = 0.005;
    env.fabric.p_error       = 0.002;
    env.fabric.p_loss_ctrl   = 0.005;
    env.fabric.p_repeat_ctrl = 0.02;
    start_system();
    // with +HOTSPOT every block sends most of its cells to the first one
    foreach (env.ports[i]) begin
      env.ports[i].p_rx_ready = 0.9;
      foreach (env.ports[j])
        if (i != j) begin
          env.ports[i].traffic.mode[env.cfgs[j].node_id] = U_ONOFF;
          env.ports[i].traffic.load[env.cfgs[j].node_id] = 0.3;
          if ($test$plusargs("HOTSPOT")) begin
            env.ports[i].traffic.mode[env.cfgs[j].node_id] = U_BERNOULLI;
            env.ports[i].traffic.load[env.cfgs[j].node_id] = (j == 0) ? 0.7 : 0.1;
          end
        end
    end
    env.cycles(8000);
    env.fabric.p_loss      = 0.0;
    env.fabric.p_error     = 0.0;
    env.fabric.p_loss_ctrl = 0.0;
    env.drain(name, 20000);
    env.finish_checks(name);
    foreach (env.ports[i]) env.check_counters(i);
    no_window_errors();
    check(env.sb.total_delivered() > 10000, "too few cells delivered end to end");
  endtask

  // Four blocks, one of which is reset under traffic and configured again:
  // the others see its flows restart, with the counts continuing at their
  // end and starting from zero at its own.
  task t_system_reset();
    start_system();
    foreach (env.ports[i]) begin
      env.ports[i].p_rx_ready = 0.9;
      foreach (env.ports[j])
        if (i != j) begin
          env.ports[i].traffic.mode[env.cfgs[j].node_id] = U_BERNOULLI;
          env.ports[i].traffic.load[env.cfgs[j].node_id] = 0.25;
        end
    end
    env.cycles(3000);
    for (int round = 0; round < 2; round++) begin
      int victim = 1 + round;
      env.reset_dut(victim);
      env.configure(victim);
      foreach (env.ports[j])
        if (j != victim) begin
          env.ports[victim].traffic.mode[env.cfgs[j].node_id] = U_BERNOULLI;
          env.ports[victim].traffic.load[env.cfgs[j].node_id] = 0.25;
        end
      env.wait_up(name, up_limit(400));
      env.cycles(2000);
    end
    env.drain(name, 20000);
    env.finish_checks(name);
    foreach (env.ports[i]) begin
      env.check_counters(i);
      env.check_status(i);
    end
    no_window_errors();
  endtask

  // ---------------------------------------------------------------------------
  // Targets
  // ---------------------------------------------------------------------------
  task t_tx_full_rate();
    longint c0;
    longint a0;
    real share;
    start(8);
    traffic_from_dut(U_SATURATE, 1.0);
    env.cycles(1500);
    c0 = dut.tx_cycles;
    a0 = dut.tx_lane_accepts;
    env.cycles(4000);
    share = real'(dut.tx_lane_accepts - a0) / real'(2 * (dut.tx_cycles - c0));
    figure("lane accepts per lane-cycle", 100.0 * share, "%", "100%");
    check(dut.tx_lane_accepts - a0 == 2 * (dut.tx_cycles - c0),
           $sformatf("lanes accepted on %0.3f%% of lane-cycles", 100.0 * share));
    finish();
  endtask

  task t_rx_rate();
    longint c0;
    longint r0;
    longint g0;
    real share;
    start(8);
    traffic_to_dut(U_SATURATE, 1.0);
    env.cycles(1500);
    c0 = now;
    r0 = dut.rx_cells;
    g0 = model.granted_total;
    env.cycles(4000);
    share = real'(dut.rx_cells - r0) / real'(2 * (now - c0));
    figure("receive lane deliveries per lane-cycle", 100.0 * share, "%", ">= 99%");
    figure("cells granted per cycle", real'(model.granted_total - g0) / real'(now - c0), "cells/cycle", "2.0");
    begin
      longint st = 0;
      for (int l = 0; l < num_links; l++) st += env.fabric.stalls[dut.end_id][l];
      figure("link receive cycles not ready", real'(st), "link-cycles", "none");
    end
    check(share >= 0.99, $sformatf("receive lanes delivered on %0.3f%% of lane-cycles", 100.0 * share));
    finish();
  endtask

  task t_latency();
    start(2);
    model.check_latency = 1;
    traffic_to_dut(U_BERNOULLI, 0.05);
    traffic_from_dut(U_BERNOULLI, 0.05);
    env.cycles(8000);
    figure("transmit handshake to link", model.max_tx_latency, "cycles", "<= 4");
    figure("link handshake to receive lane, in order", model.max_rx_latency, "cycles", "<= 8");
    figure("CREDIT to first pulse", model.max_credit_latency, "cycles", "<= 6");
    check(model.rx_latency_cells > 100, "too few in-order cells measured");
    finish();
  endtask

  task t_credit_shares();
    longint d0 [4];
    longint total = 0;
    int weights [4] = '{1, 2, 4, 8};
    dut.cfg.rate = 384;
    for (int k = 0; k < 4; k++) dut.cfg.weight[(self + 1 + k) % num_nodes] = weights[k];
    start(4);
    traffic_to_dut(U_SATURATE, 1.0);
    env.cycles(1500);
    for (int k = 0; k < 4; k++) d0[k] = env.sb.delivered[peer_id(k)][self];
    env.cycles(20000);
    for (int k = 0; k < 4; k++) begin
      d0[k] = env.sb.delivered[peer_id(k)][self] - d0[k];
      total += d0[k];
    end
    for (int k = 0; k < 4; k++) begin
      real share = real'(d0[k]) / real'(total);
      real want  = real'(weights[k]) / 15.0;
      figure($sformatf("share of weight %0d", weights[k]), 100.0 * share, "%",
             $sformatf("%0.2f%% +- 2%% of it", 100.0 * want));
      check(share >= 0.98 * want && share <= 1.02 * want,
             $sformatf("weight %0d: share %0.4f, weight share %0.4f", weights[k], share, want));
    end
    $display("cells delivered per source: %0d %0d %0d %0d of %0d", d0[0], d0[1], d0[2], d0[3], total);
    figure("delivered rate", real'(total) / 20000.0, "cells/cycle", "1.5");
    finish(30000);
  endtask

  task measure_rate(int rate, int span);
    longint r0 = dut.rx_cells;
    real got;
    real want = real'(rate) / 256.0;
    env.set_rate(0, rate);
    env.cycles(1000);
    r0 = dut.rx_cells;
    env.cycles(span);
    got = real'(dut.rx_cells - r0) / real'(span);
    figure($sformatf("delivered rate at RATE %0d", rate), got, "cells/cycle", $sformatf("%0.3f +- 1%%", want));
    check(got >= 0.99 * want && got <= 1.01 * want,
           $sformatf("RATE %0d: %0.4f cells per cycle, configured %0.4f", rate, got, want));
  endtask

  task t_rate_accuracy();
    start(8);
    traffic_to_dut(U_SATURATE, 1.0);
    measure_rate(256, 6000);
    measure_rate(384, 6000);
    finish();
  endtask

  task t_single_flow();
    longint r0;
    real got;
    start(1);
    traffic_to_dut(U_SATURATE, 1.0);
    env.cycles(1500);
    r0 = dut.rx_cells;
    env.cycles(6000);
    got = real'(dut.rx_cells - r0) / 6000.0;
    figure("one flow, delivered", got, "cells/cycle", ">= 0.95");
    check(got >= 0.95, $sformatf("one flow delivered %0.4f cells per cycle", got));
    finish();
  endtask

  task t_no_window_drop();
    start(8);
    env.fabric.p_repeat_ctrl = 0.1;
    dut.p_rx_ready = 0.6;
    traffic_to_dut(U_ONOFF, 1.0);
    traffic_from_dut(U_ONOFF, 0.5);
    for (int phase = 0; phase < 4; phase++) begin
      dut.rx_stall = (phase % 2 == 1);
      env.cycles(1500);
    end
    dut.rx_stall = 0;
    finish();
    no_window_errors();
  endtask

  // ---------------------------------------------------------------------------
  // Recovery
  // ---------------------------------------------------------------------------
  // A gap becomes known when a later cell of the flow, or a STATUS with a
  // newer sent count, is taken from a link; its skip shows as the release of
  // the next cell that was stored.
  task t_loss_recovery();
    int src;
    int timeout = 200;
    int worst_early = 1 << 30;
    int worst_late = 0;
    int lost_seqs [$];
    start(2, timeout);
    src = peer_id(0);
    model.log_on = 1;
    env.peers[0].traffic.mode[self] = U_BERNOULLI;
    env.peers[0].traffic.load[self] = 0.3;
    for (int k = 0; k < 6; k++) begin
      int q = add16(peer(0).tx_sent[self], 20);
      fab_fault f = new(T_DATA, src, self, F_DROP);
      f.seq = q;
      env.fabric.add_fault(f);
      lost_seqs.push_back(q);
      env.cycles(3 * timeout);
    end
    finish();
    foreach (lost_seqs[i]) begin
      longint known = -1;
      longint freed = -1;
      int q = lost_seqs[i];
      foreach (model.log_src[j])
        if (model.log_src[j] == src) begin
          int d = diff16(model.log_seq[j], q);
          if (!model.log_release[j] && d >= 1 && d < 32768 && known < 0) known = model.log_at[j];
          if (model.log_release[j] && d >= 1 && d < 32768 && freed < 0) freed = model.log_at[j];
        end
      if (known < 0 || freed < 0) begin
        fail(name, $sformatf("lost seq %0d: gap never known or never passed", q));
        continue;
      end
      if (freed - known < worst_early) worst_early = int'(freed - known);
      if (freed - known > worst_late) worst_late = int'(freed - known);
      check(freed - known >= timeout, $sformatf("seq %0d passed %0d cycles after its gap was known", q, freed - known));
      check(freed - known <= 2 * timeout + 8 + 8,
             $sformatf("seq %0d passed %0d cycles after its gap was known", q, freed - known));
    end
    figure("gap known to next release, least", worst_early, "cycles", $sformatf(">= %0d", timeout));
    figure("gap known to next release, most", worst_late, "cycles", $sformatf("<= %0d plus release", 2 * timeout + 8));
  endtask

  // Lose one message of a flow that needs it and time the flow's next
  // progress against the refresh period.
  task control_case(string what, int kind, int from, int to, int k, bit dut_sends, int refresh);
    fab_fault f = new(kind, from, to, F_DROP);
    longint t0;
    longint delivered0;
    int burst = 12;
    int p = peer_id(k);
    f.stop_at = now + 2000;
    if (kind == T_STATUS) f.init = 0;
    if (kind == T_CREDIT) f.ack = 0;
    env.fabric.add_fault(f);
    t0 = now;
    if (dut_sends) begin
      delivered0 = env.sb.delivered[self][p];
      dut.queued[p] += burst;
    end else begin
      delivered0 = env.sb.delivered[p][self];
      env.peers[k].queued[self] += burst;
    end
    while ((dut_sends ? env.sb.delivered[self][p] : env.sb.delivered[p][self]) < delivered0 + burst &&
           now - t0 < 4 * refresh)
      env.cycles(1);
    f.count = 0;
    figure({what, ", burst delivered after"}, real'(now - t0), "cycles",
           $sformatf("<= refresh %0d plus round trips", refresh));
    check(f.hits >= 1, {what, ": no message was dropped"});
    check(now - t0 <= refresh + 4 * 100 + 64, $sformatf("%s: burst took %0d cycles", what, now - t0));
    env.cycles(300);
  endtask

  task t_control_loss();
    int refresh = 600;
    start(2, 200, refresh);
    env.cycles(refresh);
    control_case("STATUS to the block lost", T_STATUS, peer_id(0), self, 0, 0, refresh);
    control_case("CREDIT from the block lost", T_CREDIT, self, peer_id(0), 0, 0, refresh);
    control_case("STATUS from the block lost", T_STATUS, self, peer_id(1), 1, 1, refresh);
    control_case("CREDIT to the block lost", T_CREDIT, peer_id(1), self, 1, 1, refresh);
    finish();
  endtask

  task t_link_down();
    bit [31:0] v;
    longint sent2;
    start(4);
    // words wait in the link registers, so some are there when a link goes
    dut.p_link_ready       = 0.6;
    model.check_tx_latency = 0;
    model.expire_after     = 64;
    traffic_to_dut(U_BERNOULLI, 0.3);
    traffic_from_dut(U_BERNOULLI, 0.3);
    env.cycles(1000);
    for (int l = 1; l < num_links; l += 2) begin
      dut.link_up[l] = 0;
      env.cycles(800);
      dut.link_up[l] = 1;
      env.cycles(800);
    end
    // a link disabled by configuration carries nothing from the block
    env.set_link_enable(0, 4'b1011);
    env.cycles(8);
    sent2 = model.cnt[C_LINK_SENT][2];
    env.cycles(800);
    check(model.cnt[C_LINK_SENT][2] == sent2, "words sent on a link disabled by LINK_ENABLE");
    env.set_link_enable(0, 4'b1111);
    env.cycles(800);
    finish();
    for (int l = 0; l < num_links; l++) env.check_counter(0, C_LINK_DISCARDED, l);
    dut.apb.read(R_ERROR, v);
    figure("words discarded on link down", real'(model.cnt[C_LINK_DISCARDED][1] + model.cnt[C_LINK_DISCARDED][3]),
           "words", "counted");
    check(v[2] == (model.cnt[C_LINK_DISCARDED][1] + model.cnt[C_LINK_DISCARDED][3] > 0),
          $sformatf("sticky LINK_DISCARDED %0d", v[2]));
  endtask

  task t_peer_reset();
    longint t0;
    int p;
    int bound;
    start(4);
    traffic_to_dut(U_BERNOULLI, 0.3);
    traffic_from_dut(U_BERNOULLI, 0.3);
    env.cycles(1500);
    for (int k = 0; k < 2; k++) begin
      p = peer_id(k);
      peer(k).reset();
      env.sb.flush_node(p);
      t0 = now;
      bound = 2 * peer(k).cfg.quiet + 2 * peer(k).cfg.refresh;
      while (!(dut.dest_up_prev[p] && peer(k).tx_state[self] == S_UP && now - t0 > 8) && now - t0 < 3 * bound)
        env.cycles(1);
      // the flow to the peer must first have gone down
      figure($sformatf("peer %0d back up after", p), real'(now - t0), "cycles", $sformatf("<= %0d", bound));
      check(now - t0 <= bound, $sformatf("peer %0d: flows back up %0d cycles after its reset", p, now - t0));
      env.cycles(1000);
    end
    finish();
  endtask

  // A peer disabled by configuration under traffic: both flows go down at
  // once, its window is emptied, and the flows start again once re-enabled.
  task t_peer_disable();
    int p;
    longint pulses;
    bit [31:0] mask;
    start(3);
    p = peer_id(1);
    traffic_to_dut(U_BERNOULLI, 0.3);
    traffic_from_dut(U_BERNOULLI, 0.3);
    env.cycles(1500);
    mask = dut.cfg.peer_enable;
    mask[p] = 0;
    env.set_peer_enable(0, mask);
    env.cycles(20);
    check(!dut.dest_up_prev[p], "destination still up after its peer was disabled");
    pulses = dut.credit_pulses[p];
    env.cycles(1000);
    check(dut.credit_pulses[p] == pulses, "credits given to a disabled peer");
    check(!model.rx_up[p], "receiver flow of a disabled peer taken up");
    mask[p] = 1;
    env.set_peer_enable(0, mask);
    env.wait_up(name, up_limit(dut.cfg.refresh));
    env.cycles(1500);
    finish();
    env.check_counter(0, C_RX_DELIVERED, p);
    env.check_counter(0, C_TX_SENT, p);
  endtask

  // ---------------------------------------------------------------------------
  // Review findings
  // ---------------------------------------------------------------------------
  // F1: a refresh CREDIT that the block sent just before it saw the INIT of
  // a restarted peer arrives after the ACK, and must not raise the limit.
  task t_restart_stale_credit();
    int p;
    fab_fault f;
    start(2, 200, 64);
    p = peer_id(0);
    traffic_to_dut(U_SATURATE, 1.0);
    env.cycles(2000);
    for (int round = 0; round < 3; round++) begin
      peer(0).reset();
      env.sb.flush(p, self);
      env.sb.flush(self, p);
      // hold the CREDITs of the old flow around the INIT's arrival
      while (peer(0).tx_state[self] != S_INIT) env.cycles(1);
      f = new(T_CREDIT, self, p, F_DELAY, 150, -1);
      f.ack   = 0;
      f.from  = now - 100;
      f.stop_at = now + 100;
      env.fabric.add_fault(f);
      while (peer(0).tx_state[self] != S_UP) env.cycles(1);
      check(f.hits > 0, "no CREDIT was held past the ACK");
      env.cycles(1500);
    end
    finish();
    no_window_errors();
  endtask

  // F2: one cell lost, the cells sprayed after it arrive late but within the
  // maximum delay, and only the lost one is counted LOST.
  task t_late_sprayed_cells();
    int p;
    int timeout = 130;
    env.fabric.delay_min = 20;
    env.fabric.delay_max = 80;
    start(1, timeout);
    p = peer_id(0);
    env.peers[0].traffic.mode[self] = U_BERNOULLI;
    env.peers[0].traffic.load[self] = 0.04;
    for (int round = 0; round < 5; round++) begin
      int q = add16(peer(0).tx_sent[self], 3);
      fab_fault drop = new(T_DATA, p, self, F_DROP);
      drop.seq = q;
      env.fabric.add_fault(drop);
      for (int j = 1; j <= 8; j++) begin
        fab_fault f = new(T_DATA, p, self, F_DELAY, (j % 2 == 1) ? 20 : 80);
        f.seq = add16(q, j);
        env.fabric.add_fault(f);
      end
      env.cycles(1200);
    end
    finish();
    env.check_counter(0, C_RX_STALE, p, 0);
    env.check_counter(0, C_RX_LOST, p, 5);
  endtask

  // F3: two STATUS messages of one flow swap places, and the flow's credits
  // resume at once instead of after a refresh period.
  task t_status_reorder();
    int p;
    int refresh = 2000;
    start(1, 200, refresh);
    p = peer_id(0);
    env.cycles(500);
    for (int round = 0; round < 3; round++) begin
      fab_fault slow = new(T_STATUS, p, self, F_DELAY, 80);
      fab_fault fast = new(T_STATUS, p, self, F_DELAY, 20);
      longint t0;
      longint d0 = env.sb.delivered[p][self];
      slow.init = 0;
      fast.init = 0;
      env.fabric.add_fault(slow);
      env.peers[0].st_due[self] = 1;
      env.cycles(2);
      env.fabric.add_fault(fast);
      env.peers[0].queued[self] += 6;
      t0 = now;
      while (env.sb.delivered[p][self] < d0 + 6 && now - t0 < refresh) env.cycles(1);
      figure($sformatf("round %0d, six cells delivered after", round), real'(now - t0), "cycles", "< 300");
      check(now - t0 < 300, $sformatf("credits resumed %0d cycles after the reordered STATUS", now - t0));
      check(slow.hits == 1 && fast.hits == 1, "STATUS messages were not reordered");
      env.cycles(refresh / 2);
    end
    finish();
  endtask

  // Model case 1: the block is reset just after its INIT leaves, and the
  // peer's ACK to that INIT is held for the fabric's maximum delay. It must
  // arrive while the block is quiet and be dropped, and the flow must come
  // up only through the ACK to a new INIT.
  task t_stale_ack_after_reset();
    int p;
    start(1);
    p = peer_id(0);
    for (int round = 0; round < 2; round++) begin
      fab_fault hold;
      longint d0;
      env.reset_dut(0);
      env.configure(0);
      while (model.tx_state[p] != S_INIT) env.cycles(1);
      hold = new(T_CREDIT, p, self, F_DELAY, env.fabric.max_delay());
      hold.ack = 1;
      env.fabric.add_fault(hold);
      env.reset_dut(0);
      check(hold.hits == 0, "the ACK left before the reset");
      while (hold.hits == 0) env.cycles(1);
      hold.count = 0;
      env.configure(0);
      env.wait_up(name, up_limit(dut.cfg.refresh));
      d0 = env.sb.delivered[self][p];
      dut.queued[p] += 20;
      env.cycles(600);
      check(env.sb.delivered[self][p] >= d0 + 20, "cells of the new flow not delivered");
      check(diff16(model.st_number[p], peer(0).rx_number[self]) < 8,
            $sformatf("peer took STATUS number %0d, block sent %0d", peer(0).rx_number[self], model.st_number[p]));
    end
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Corners
  // ---------------------------------------------------------------------------
  // Two cells to one destination in one cycle with exactly one credit left:
  // lane 0 is sent, lane 1 dropped for NO_CREDIT.
  task t_two_cells_one_credit();
    int p;
    bit [31:0] v;
    tx_cell_t c;
    longint sent0;
    start(1);
    p = peer_id(0);
    dut.use_credits = 1;
    dut.queued[p] = 5;
    while (dut.queued[p] > 0 || dut.lane_busy[0] || dut.lane_busy[1]) env.cycles(1);
    env.cycles(400);
    // one credit held, nothing in flight
    dut.hold_backlog = 1;
    env.peers[0].rx_backlog[self] = 0;
    check(dut.credits[p] == 0, $sformatf("upstream holds %0d credits", dut.credits[p]));
    env.peers[0].rx_backlog[self] = 1 + int'(diff16(peer(0).rx_granted[self], peer(0).rx_reported[self]));
    env.cycles(300);
    check(dut.credits[p] == 1, $sformatf("upstream holds %0d credits, wanted 1", dut.credits[p]));
    sent0 = model.cnt[C_TX_SENT][p];
    c.dest = p;
    c.eop  = 1;
    dut.script.push_back(c);
    dut.script.push_back(c);
    env.cycles(50);
    check(model.cnt[C_TX_SENT][p] == sent0 + 1, "lane 0 cell not sent");
    env.check_counter(0, C_TX_NO_CREDIT, p, 1);
    dut.apb.read(R_ERROR, v);
    check(v[1] == 1, "sticky NO_CREDIT not set");
    dut.apb.write(R_ERROR, 32'h2);
    dut.apb.read(R_ERROR, v);
    check(v[1] == 0, "sticky NO_CREDIT not cleared by writing one");
    dut.hold_backlog = 0;
    finish();
  endtask

  // Two CREDITs for one destination in one cycle, beside a transmit to it
  task t_two_credits_one_cycle();
    int p;
    fab_fault hold;
    start(1);
    p = peer_id(0);
    traffic_from_dut(U_BERNOULLI, 0.2);
    env.cycles(1000);
    for (int round = 0; round < 8; round++) begin
      int g;
      msg_t a;
      msg_t b;
      hold = new(T_CREDIT, p, self, F_DROP, 0, -1);
      hold.ack = 0;
      env.fabric.add_fault(hold);
      env.cycles(150);
      g = peer(0).rx_granted[self];
      a = msg_blank(T_CREDIT, p, self);
      b = msg_blank(T_CREDIT, p, self);
      a.limit = add16(g, -(1 + round % 3));
      b.limit = g;
      if (round % 2) begin
        msg_t t = a;
        a = b;
        b = t;
      end
      env.fabric.inject(dut.end_id, 0, encode(a), 0, 10);
      env.fabric.inject(dut.end_id, 1, encode(b), 0, 10);
      hold.count = 0;
      env.cycles(300);
    end
    finish();
  endtask

  // A head that arrives in the cycle its skip comes due is either stored and
  // released, or skipped as LOST and then dropped as STALE, never both. The
  // cell after it arrives fast, which makes the gap known, and the head's
  // arrival is swept over the cycles around its timeout.
  task t_head_at_skip();
    int p;
    int timeout = 120;
    int swept = 0;
    bit [31:0] lost_v;
    bit [31:0] stale_v;
    longint lost_by_fabric;
    start(1, timeout);
    p = peer_id(0);
    env.peers[0].traffic.mode[self] = U_SATURATE;
    env.cycles(500);
    for (int x = -4; x <= 8; x++) begin
      int q = add16(peer(0).tx_sent[self], 4);
      fab_fault late = new(T_DATA, p, self, F_DELAY, 20 + timeout + x + 4);
      fab_fault next = new(T_DATA, p, self, F_DELAY, 20);
      late.seq = q;
      next.seq = add16(q, 1);
      env.fabric.add_fault(late);
      env.fabric.add_fault(next);
      while (late.hits == 0) env.cycles(1);
      env.sb.excuse(late.last_data);
      swept++;
      env.cycles(timeout + 100);
    end
    env.drain(name, 20000);
    env.sb.check_drained(name);
    lost_by_fabric = env.sb.lost[p][self] + env.sb.tail_lost(p, self);
    dut.apb.read(counter_addr(C_RX_LOST, p), lost_v);
    dut.apb.read(counter_addr(C_RX_STALE, p), stale_v);
    figure("heads skipped in the cycle of their arrival", real'(env.sb.flushed[p][self]), "cells",
           $sformatf("0 to %0d, each counted LOST and STALE", swept));
    check(longint'(stale_v) == env.sb.flushed[p][self],
          $sformatf("STALE %0d, heads skipped %0d", stale_v, env.sb.flushed[p][self]));
    check(longint'(lost_v) == lost_by_fabric + env.sb.flushed[p][self],
          $sformatf("LOST %0d, heads skipped %0d and lost by the fabric %0d", lost_v, env.sb.flushed[p][self],
                    lost_by_fabric));
  endtask

  // Two arrivals of one source in one bank in one cycle, and two arrivals of
  // one number in one cycle
  task t_same_bank_arrivals();
    int p;
    start(1);
    p = peer_id(0);
    env.peers[0].one_per_flow = 1;
    env.peers[0].traffic.mode[self] = U_SATURATE;
    env.cycles(600);
    for (int round = 0; round < 20; round++) begin
      int q = add16(peer(0).tx_sent[self], 8);
      fab_fault a = new(T_DATA, p, self, F_DELAY, 60);
      fab_fault b = new(T_DATA, p, self, F_DELAY, 56);
      a.seq = q;
      b.seq = add16(q, 4);
      env.fabric.add_fault(a);
      env.fabric.add_fault(b);
      env.cycles(40);
    end
    env.peers[0].traffic.mode[self] = U_BERNOULLI;
    env.peers[0].traffic.load[self] = 0.02;
    env.cycles(300);
    for (int round = 0; round < 4; round++) begin
      msg_t m = msg_blank(T_DATA, p, self);
      fab_fault f = new(T_DATA, p, self, F_DELAY, 40);
      f.seq = peer(0).tx_sent[self];
      env.fabric.add_fault(f);
      env.peers[0].queued[self] += 1;
      while (f.hits == 0) env.cycles(1);
      m.seq  = f.seq;
      m.data = f.last_data;
      for (int i = 0; i < env.sb.pending[p][self].size(); i++)
        if (env.sb.pending[p][self][i].data == m.data) m.eop = env.sb.pending[p][self][i].eop;
      env.fabric.inject(dut.end_id, (f.last_link + 1) % num_links, encode(m), 0, 39);
      env.cycles(200);
    end
    finish(20000, 1, 0);
    env.check_counter(0, C_RX_DUPLICATE, p, 4);
    env.check_counter(0, C_RX_STALE, p, 0);
  endtask

  // A flush of a source in the cycle one of its cells is released: the
  // consumer is let go around the arrival of a restart INIT.
  task t_flush_at_release();
    int p;
    bit [31:0] delivered_v;
    bit [31:0] restart_v;
    start(1, 200, 300);
    p = peer_id(0);
    env.peers[0].traffic.mode[self] = U_SATURATE;
    env.cycles(800);
    for (int x = -3; x <= 3; x++) begin
      fab_fault f = new(T_STATUS, p, self, F_DELAY, 40);
      f.init = 1;
      dut.rx_stall = 1;
      env.cycles(200);
      peer(0).tx_down(self);
      env.sb.flush(p, self);
      env.fabric.add_fault(f);
      while (f.hits == 0) env.cycles(1);
      env.cycles(40 + x);
      dut.rx_stall = 0;
      env.cycles(600);
    end
    finish();
    dut.apb.read(counter_addr(C_RX_DELIVERED, p), delivered_v);
    dut.apb.read(counter_addr(C_RX_RESTART, p), restart_v);
    figure("cells dropped by restarts", real'(restart_v), "cells", "every stored cell delivered or dropped once");
    check(longint'(delivered_v) == env.sb.delivered[p][self],
           $sformatf("RX_DELIVERED %0d, delivered %0d", delivered_v, env.sb.delivered[p][self]));
    check(longint'(restart_v) + longint'(delivered_v) + env.sb.lost[p][self] == env.sb.sent[p][self],
           $sformatf("RX_RESTART %0d plus RX_DELIVERED %0d is not the %0d cells sent", restart_v, delivered_v,
                     env.sb.sent[p][self]));
  endtask

  // Sequence numbers and counts wrap across 2^16 inside a window
  task t_count_wrap();
    int p;
    dut.cfg.rate = 512;
    start(1);
    p = peer_id(0);
    env.peers[0].one_per_flow = 0;
    env.peers[0].traffic.mode[self] = U_SATURATE;
    dut.traffic.mode[p] = U_SATURATE;
    while ((env.sb.delivered[p][self] < 66000 || env.sb.delivered[self][p] < 66000) && errors == 0 && now < 120000)
      env.cycles(1000);
    figure("cells through one flow to the block", real'(env.sb.delivered[p][self]), "cells", "> 65536");
    figure("cells through one flow from the block", real'(env.sb.delivered[self][p]), "cells", "> 65536");
    check(env.sb.delivered[p][self] > 65536 && env.sb.delivered[self][p] > 65536, "counts did not wrap");
    finish();
  endtask

  // A restart of the flow while its window holds cells
  task t_restart_with_window();
    int p;
    bit [31:0] v;
    start(1);
    p = peer_id(0);
    env.peers[0].traffic.mode[self] = U_SATURATE;
    env.cycles(800);
    dut.rx_stall = 1;
    env.cycles(300);
    peer(0).tx_down(self);
    env.sb.flush(p, self);
    while (peer(0).tx_state[self] != S_UP) env.cycles(1);
    dut.rx_stall = 0;
    env.cycles(1500);
    finish();
    dut.apb.read(counter_addr(C_RX_RESTART, p), v);
    figure("cells dropped by the restart", real'(v), "cells", "> 0");
    check(v > 0 && longint'(v) == env.sb.flushed[p][self],
           $sformatf("RX_RESTART %0d, cells dropped %0d", v, env.sb.flushed[p][self]));
  endtask

  // A restart while cells of the flow wait behind a stalled consumer, some of
  // them already chosen for a lane: the consumer is let go at several points
  // around the INIT's arrival. The new flow must start at the head after every
  // chosen cell, so none of its cells is dropped as STALE.
  task t_restart_stalled_consumer();
    int p;
    start(1, 200, 300);
    p = peer_id(0);
    env.peers[0].traffic.mode[self] = U_SATURATE;
    env.cycles(800);
    for (int x = -6; x <= 6; x += 3) begin
      fab_fault f = new(T_STATUS, p, self, F_DELAY, 40);
      f.init = 1;
      dut.rx_stall = 1;
      env.cycles(150);
      env.peers[0].tx_down(self);
      env.sb.flush(p, self);
      env.fabric.add_fault(f);
      while (f.hits == 0) env.cycles(1);
      env.cycles(40 + x);
      dut.rx_stall = 0;
      env.cycles(800);
    end
    finish();
    env.check_counter(0, C_RX_STALE, p, 0);
    env.check_counter(0, C_RX_LOST, p, 0);
    env.check_counter(0, C_RX_OUT_OF_WINDOW, p, 0);
  endtask

  // A stalled consumer fills every window; credits stop and no cell is lost
  task t_stalled_consumer();
    longint c0;
    start(8);
    traffic_to_dut(U_SATURATE, 1.0);
    env.cycles(800);
    dut.rx_stall = 1;
    env.cycles(1500);
    c0 = model.credit_msgs;
    foreach (env.peers[k])
      check(diff16(peer(k).tx_limit[self], peer(k).tx_sent[self]) == 0 ||
             diff16(peer(k).rx_granted[self], 0) >= 0,
             "credits still given");
    env.cycles(1000);
    dut.rx_stall = 0;
    env.cycles(1500);
    finish();
    foreach (env.peers[k]) env.check_counter(0, C_RX_LOST, peer_id(k), 0);
  endtask

  // Core reset with every window holding cells
  task t_reset_full_windows();
    start(8);
    traffic_to_dut(U_SATURATE, 1.0);
    traffic_from_dut(U_BERNOULLI, 0.2);
    env.cycles(800);
    dut.rx_stall = 1;
    env.cycles(800);
    env.reset_dut(0);
    dut.rx_stall = 0;
    env.configure(0);
    env.wait_up(name, up_limit(400));
    env.cycles(1500);
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Resets and registers
  // ---------------------------------------------------------------------------
  task t_apb_reset();
    bit [31:0] v;
    start(2);
    traffic_to_dut(U_BERNOULLI, 0.3);
    traffic_from_dut(U_BERNOULLI, 0.3);
    for (int round = 0; round < 6; round++) begin
      fork
        dut.apb.write(R_STATUS_STEP, 16 + round);
        begin
          repeat (1 + round % 3) @(posedge dut.vif.pclk);
          dut.vif.presetn <= 0;
          repeat (4) @(posedge dut.vif.pclk);
          dut.vif.presetn <= 1;
        end
      join
      dut.apb.read(R_ID, v);
      check(v == ID_VALUE, $sformatf("first read after APB reset: ID %08h", v));
      dut.apb.read(R_STATUS_STEP, v);
      check(v == 16 || v == 16 + round || (round > 0 && v == 16 + round - 1) || v < 16 + round,
             $sformatf("STATUS_STEP %0d after an abandoned write of %0d", v, 16 + round));
      dut.apb.write(R_STATUS_STEP, 16);
      env.cycles(300);
    end
    finish();
  endtask

  task t_first_access();
    bit [31:0] v;
    bit err;
    bit done;
    start(1);
    // core reset: the first access after rst_n rises is served
    dut.vif.rst_n <= 0;
    env.cycles(1);
    env.sb.flush_node(self);
    env.cycles(8);
    model.reset();
    dut.clear_upstream();
    dut.active_from = -1;
    dut.vif.rst_n <= 1;
    dut.apb.read(R_ID, v);
    check(v == ID_VALUE, $sformatf("first read after core reset: ID %08h", v));
    dut.apb.read(R_NODE_CONTROL, v);
    check(v == 0, $sformatf("NODE_CONTROL %08h after core reset", v));
    // APB reset: the first access after presetn rises is served
    dut.vif.presetn <= 0;
    repeat (4) @(posedge dut.vif.pclk);
    dut.vif.presetn <= 1;
    dut.apb.transfer(0, R_ID, 0, 0, v, err, done);
    check(done && !err && v == ID_VALUE, $sformatf("first read after APB reset: %08h error %0d", v, err));
    // access while the core is in reset
    dut.vif.rst_n <= 0;
    env.cycles(1);
    env.sb.flush_node(self);
    model.reset();
    dut.clear_upstream();
    dut.active_from = -1;
    env.cycles(3);
    dut.apb.read(R_ID, v, 1);
    check(v == 0, "read in core reset returned data");
    model.reset();
    dut.vif.rst_n <= 1;
    env.cycles(2);
    env.configure(0);
    env.wait_up(name, up_limit(400));
    traffic_to_dut(U_BERNOULLI, 0.2);
    traffic_from_dut(U_BERNOULLI, 0.2);
    env.cycles(1000);
    finish();
  endtask

  typedef struct {
    int        addr;
    bit [31:0] reset;
    bit [31:0] mask;
    bit        ro;
  } reg_row_t;

  task t_register_map();
    reg_row_t rows [$];
    bit [31:0] v;
    env.reset_all();
    rows.push_back('{R_ID, ID_VALUE, 32'h0, 1});
    rows.push_back('{R_STATUS, 0, 32'h0, 1});
    rows.push_back('{R_ERROR, 0, 32'h0, 1});
    rows.push_back('{R_LINK_UP, 32'hf, 32'h0, 1});
    rows.push_back('{R_RX_FLOW_UP, 0, 32'h0, 1});
    rows.push_back('{R_TX_FLOW_STATE, 0, 32'h0, 1});
    rows.push_back('{R_TX_FLOW_STATE + 4, 0, 32'h0, 1});
    rows.push_back('{R_NODE_CONTROL, 0, 32'h1, 0});
    rows.push_back('{R_NODE_ID, 0, 32'h1f, 0});
    rows.push_back('{R_PEER_ENABLE, 32'hffffffff, 32'hffffffff, 0});
    rows.push_back('{R_LINK_ENABLE, 32'hf, 32'hf, 0});
    rows.push_back('{R_QUANTUM, 8, 32'hff, 0});
    rows.push_back('{R_RATE, 32'h200, 32'h3ff, 0});
    rows.push_back('{R_BUCKET_DEPTH, 64, 32'hffff, 0});
    rows.push_back('{R_LOSS_TIMEOUT, 4096, 32'hffff, 0});
    rows.push_back('{R_QUIET_TIME, 4096, 32'hffff, 0});
    rows.push_back('{R_REFRESH_PERIOD, 1024, 32'hffff, 0});
    rows.push_back('{R_STATUS_STEP, 32, 32'hffff, 0});
    for (int s = 0; s < NN; s++) rows.push_back('{R_WEIGHT + 4 * s, 1, 32'hff, 0});

    // reset values
    foreach (rows[i]) begin
      dut.apb.read(rows[i].addr, v);
      check(v == rows[i].reset, $sformatf("register %04h resets to %08h, map gives %08h", rows[i].addr, v,
                                           rows[i].reset));
    end
    for (int s = 0; s < NN; s++)
      for (int c = 0; c <= int'(C_RX_RESTART); c++) begin
        dut.apb.read(counter_addr(counter_t'(c), s), v);
        check(v == 0, $sformatf("counter %04h resets to %0d", counter_addr(counter_t'(c), s), v));
      end

    // read-only registers ignore writes without error
    foreach (rows[i])
      if (rows[i].ro && rows[i].addr != R_ERROR) begin
        dut.apb.write(rows[i].addr, 32'hffffffff);
        dut.apb.read(rows[i].addr, v);
        check(v == rows[i].reset, $sformatf("read-only %04h changed to %08h", rows[i].addr, v));
      end

    // read and write registers keep their fields and read other bits as zero
    foreach (rows[i])
      if (!rows[i].ro && rows[i].addr != R_NODE_CONTROL) begin
        // every pattern keeps within the rules of its field
        bit [31:0] pattern = (rows[i].mask & 32'h5a5a5a5a) | (rows[i].addr == R_QUANTUM ? 32'h4 : 0);
        if (rows[i].addr == R_STATUS_STEP || rows[i].addr == R_REFRESH_PERIOD) pattern |= 32'h100;
        if (rows[i].addr == R_RATE) pattern = 32'h15a;
        dut.apb.write(rows[i].addr, pattern | ~rows[i].mask);
        dut.apb.read(rows[i].addr, v);
        check(v == pattern, $sformatf("register %04h: wrote %08h, read %08h", rows[i].addr, pattern, v));
        dut.apb.write(rows[i].addr, rows[i].reset);
      end

    // byte strobes
    begin
      bit [31:0] rdata;
      bit err;
      bit done;
      dut.apb.transfer(1, R_LOSS_TIMEOUT, 32'h0000_1234, 4'b0001, rdata, err, done);
      dut.apb.read(R_LOSS_TIMEOUT, v);
      check(v == 32'h1034, $sformatf("LOSS_TIMEOUT %08h after a write of byte 0", v));
      dut.apb.transfer(1, R_LOSS_TIMEOUT, 32'h0000_5678, 4'b0000, rdata, err, done);
      dut.apb.read(R_LOSS_TIMEOUT, v);
      check(v == 32'h1034, $sformatf("LOSS_TIMEOUT %08h after a write with no strobes", v));
      dut.apb.write(R_LOSS_TIMEOUT, 4096);
    end

    // refused writes
    dut.apb.write(R_QUANTUM, 3, 1);
    dut.apb.write(R_RATE, 513, 1);
    dut.apb.write(R_REFRESH_PERIOD, 63, 1);
    dut.apb.write(R_STATUS_STEP, 0, 1);
    dut.apb.read(R_QUANTUM, v);
    check(v == 8, $sformatf("QUANTUM %0d after a refused write", v));
    dut.apb.write(R_NODE_CONTROL, 1);
    dut.apb.write(R_NODE_ID, 5, 1);
    dut.apb.read(R_NODE_ID, v);
    check(v == 0, $sformatf("NODE_ID %0d written while enabled", v));
    dut.apb.read(R_STATUS, v);
    check(v[1] == 1, "STATUS.NODE_ENABLED not set");
    dut.apb.write(R_NODE_CONTROL, 0);

    // offsets outside the map and unaligned ones
    dut.apb.read('h000C, v, 1);
    dut.apb.read('h101C, v, 1);
    dut.apb.read('h200C, v, 1);
    dut.apb.read('h3014, v, 1);
    dut.apb.read('h0102, v, 1);
    dut.apb.write('h0102, 1, 1);
    dut.apb.read(R_RX_BASE + R_RX_STRIDE * NN, v, 1);
    dut.apb.read('h0200 + 4 * NN, v, 1);
    dut.apb.read('h4000, v, 1);

    // a counter is cleared by any write
    dut.apb.write(counter_addr(C_LINK_RECEIVED, 0), 32'h1234);
    dut.apb.read(counter_addr(C_LINK_RECEIVED, 0), v);
    check(v == 0, "counter not cleared by a write");
  endtask

  // STATUS messages from the block under steady traffic to four peers, each
  // due by the triggers of section 7.3 of the specification
  task t_status_step();
    start(4);
    model.check_status_step = 1;
    traffic_from_dut(U_ONOFF, 0.4);
    env.cycles(4000);
    finish();
  endtask

  // Words with a bad header are dropped and counted per link
  task t_header_errors();
    int p;
    start(2);
    p = peer_id(0);
    traffic_to_dut(U_BERNOULLI, 0.1);
    for (int k = 0; k < 12; k++) begin
      msg_t m = msg_blank(T_DATA, p, self);
      case (k % 3)
        0: m.kind = T_NONE;
        1: m.dst  = (self + 7) % num_nodes;
        2: m.src  = self;
      endcase
      m.seq  = 9;
      m.data = token(p, self, 4100000 + k);
      env.fabric.inject(dut.end_id, k % num_links, encode(m), 0, 30);
      env.cycles(20);
    end
    env.cycles(200);
    finish();
    for (int l = 0; l < num_links; l++) env.check_counter(0, C_LINK_HEADER_ERROR, l, 3);
  endtask

  // ---------------------------------------------------------------------------
  // Node disabled with words held for its links
  // ---------------------------------------------------------------------------
  // Every other number is enabled, but only the first half has a node, so
  // the block keeps sending INITs that nobody answers.
  task start_half_silent();
    bit [31:0] every = (num_nodes == 32) ? 32'hffffffff : (32'h1 << num_nodes) - 1;
    start(num_nodes / 2 - 1);
    env.set_peer_enable(0, every);
    traffic_to_dut(U_BERNOULLI, 0.1);
    traffic_from_dut(U_BERNOULLI, 0.1);
  endtask

  // All four links are held not ready for 150 cycles, so words wait in link
  // transmit, and the node is disabled. The links are freed 100 cycles after
  // the write, with the node renumbered first when a number is given.
  task hold_and_disable(int number = -1);
    longint t0;
    bit     latency = model.check_tx_latency;
    int     expire  = model.expire_after;
    dut.p_link_ready       = 0.0;
    model.check_tx_latency = 0;
    model.expire_after     = 1 << 20;
    // the disable holds the received words for 8 cycles before its write
    env.cycles(150 - 8);
    env.disable_dut(0);
    t0 = now;
    if (number >= 0) begin
      env.renumber_dut(0, number);
      self = number;
      traffic_to_dut(U_BERNOULLI, 0.1);
    end
    while (now - t0 < 100) env.cycles(1);
    dut.p_link_ready       = 1.0;
    model.check_tx_latency = latency;
    model.expire_after     = expire;
  endtask

  // The node is enabled again after a disable. Its own flows restart through
  // INIT, and each peer's flow to it goes down on a RESYNC and restarts too,
  // so cells flow both ways again.
  task restart_after_disable(string what);
    longint t0;
    longint delivered_out [NN];
    longint delivered_in  [NN];
    bit     restarted     [NN];
    int     limit = up_limit(dut.cfg.refresh);
    bit     done  = 0;
    foreach (restarted[n]) restarted[n] = 0;
    env.cycles(range(20, 200));
    t0 = now;
    env.enable_dut(0);
    while (!done && now - t0 <= limit) begin
      done = env.all_up();
      foreach (env.peers[k]) begin
        if (peer(k).tx_state[self] != S_UP) restarted[k] = 1;
        if (!restarted[k]) done = 0;
      end
      if (!done) env.cycles(1);
    end
    check(done, $sformatf("%s: flows not back up %0d cycles after the enable", what, limit));
    // The bound of a peer reset is shown but not asserted, because the
    // restarted flows send their whole windows at once and the fabric model
    // then discards words to keep its maximum delay.
    figure({what, ", flows back up after the enable"}, real'(now - t0), "cycles",
           $sformatf("%0d with links that deliver", 2 * peer(0).cfg.quiet + 2 * dut.cfg.refresh));
    foreach (env.peers[k]) begin
      delivered_out[k] = env.sb.delivered[self][peer_id(k)];
      delivered_in[k]  = env.sb.delivered[peer_id(k)][self];
    end
    env.cycles(1000);
    foreach (env.peers[k]) begin
      check(env.sb.delivered[self][peer_id(k)] > delivered_out[k],
            $sformatf("%s: no cell delivered to %0d after the restart", what, peer_id(k)));
      check(env.sb.delivered[peer_id(k)][self] > delivered_in[k],
            $sformatf("%s: no cell delivered from %0d after the restart", what, peer_id(k)));
    end
  endtask

  // No word dropped at a stop is counted as sent or discarded
  task finish_disable();
    finish();
    for (int l = 0; l < num_links; l++) env.check_counter(0, C_LINK_DISCARDED, l, 0);
    no_window_errors();
    figure("words withdrawn from link registers at the stops", real'(model.held_words), "words", "dropped");
    figure("cells held at the stops", real'(model.held_cells), "cells", "dropped");
  endtask

  // With +RX_STALL the consumer also stops, so the windows hold cells when
  // the node stops being active and every stored cell is a restart drop.
  task t_disable_held();
    start_half_silent();
    env.cycles(1500);
    dut.rx_stall = $test$plusargs("RX_STALL");
    hold_and_disable();
    dut.rx_stall = 0;
    check(model.held_words > 0, "no word waited in a link register when the node stopped");
    check(model.held_cells > 0, "no cell waited in link transmit when the node stopped");
    restart_after_disable("held words");
    finish_disable();
  endtask

  // The node takes a number that no node has while words wait for its links
  task t_disable_renumber();
    int number = num_nodes / 2 + $urandom_range(num_nodes / 2 - 1);
    start_half_silent();
    env.cycles(1500);
    hold_and_disable(number);
    check(model.held_words > 0, "no word waited in a link register when the node stopped");
    restart_after_disable($sformatf("renumbered to %0d", number));
    finish_disable();
  endtask

  // Disables at random points of the traffic with the links free. Any word
  // placed in the cycles around the stop must be one that was still allowed.
  task t_disable_in_traffic();
    start_half_silent();
    // with +BUSY_LINKS words wait in the link registers at random
    if ($test$plusargs("BUSY_LINKS")) begin
      dut.p_link_ready       = 0.7;
      model.check_tx_latency = 0;
      model.expire_after     = 64;
    end
    for (int round = 0; round < 8; round++) begin
      env.cycles(range(300, 1200));
      env.disable_dut(0);
      restart_after_disable($sformatf("round %0d", round));
    end
    finish_disable();
  endtask

  // Four blocks, two of them disabled in turn with words held for their
  // links. The cells they held reach the other blocks as missing numbers,
  // which those count LOST only when skipped before the restart.
  task t_system_disable();
    longint held = 0;
    start_system();
    foreach (env.ports[i]) begin
      env.ports[i].p_rx_ready = 0.9;
      foreach (env.ports[j])
        if (i != j) begin
          env.ports[i].traffic.mode[env.cfgs[j].node_id] = U_BERNOULLI;
          env.ports[i].traffic.load[env.cfgs[j].node_id] = 0.25;
        end
    end
    env.cycles(2000);
    for (int round = 0; round < 2; round++) begin
      int       victim = 1 + round;
      fab_port  p = env.ports[victim];
      fab_model m = env.models[victim];
      p.p_link_ready     = 0.0;
      m.check_tx_latency = 0;
      m.expire_after     = 1 << 20;
      env.cycles(150 - 8);
      env.disable_dut(victim);
      env.cycles(100);
      p.p_link_ready     = 1.0;
      m.check_tx_latency = 1;
      m.expire_after     = 6;
      check(m.held_words > 0, $sformatf("%s: no word waited in a link register when the node stopped", p.name));
      env.cycles(range(20, 200));
      env.enable_dut(victim);
      env.wait_up(name, up_limit(400));
      env.cycles(2000);
    end
    env.drain(name, 20000);
    env.finish_checks(name);
    foreach (env.ports[i]) begin
      env.check_counters(i);
      env.check_status(i);
      for (int l = 0; l < num_links; l++) env.check_counter(i, C_LINK_DISCARDED, l, 0);
      held += env.models[i].held_cells;
    end
    no_window_errors();
    figure("cells held at the stops", real'(held), "cells", "dropped");
  endtask
endclass
