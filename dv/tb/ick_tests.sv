// =============================================================================
// ick_tests.sv : directed and random tests selected by +TEST
// =============================================================================

class ick_tests;
  ick_env      env;
  ick_tm_model model;
  ick_apb      apb;
  int          failures;

  function new(ick_env env);
    this.env   = env;
    this.model = env.model;
    this.apb   = env.apb;
  endfunction

  // ===========================================================================
  // Common steps
  // ===========================================================================
  function void check(bit ok, string msg);
    if (!ok) begin
      failures++;
      $error("[test] %s", msg);
    end
  endfunction

  task finish(bit drain = 1);
    if (drain) env.drain();
    $display("[test] %0d cycles, %0d decisions, %0d cells dequeued, %0d commits landed",
             env.cycle, model.decisions, model.dequeued_cells, model.commit_changes);
    if (model.grant_gap_count > 0) check(0, $sformatf("%0d gaps between grants", model.grant_gap_count));
    model.cov.report();
    if (model.errors == 0 && failures == 0 && env.mac_errors == 0)
      $display("TEST PASSED");
    else
      $error("TEST FAILED: %0d model errors, %0d test errors", model.errors, failures);
  endtask

  task policy(int q, int code, int alpha = 2, int min = 0, int max = -1);
    apb.write(R_POLICY + 16 * q, code | (alpha << 4));
    apb.write(R_MIN + 16 * q, min);
    apb.write(R_MAX + 16 * q, (max < 0) ? env.sizes.num_cells : max);
  endtask

  task shared_size(int m);
    apb.write(R_SHARED_SIZE, m);
  endtask

  function ick_pkt pkt(int len, bit [15:0] dest, int cls, int src = 0, int prio = -1);
    ick_pkt packet = new(len, dest, cls, src, (prio < 0) ? cls : prio);
    return packet;
  endfunction

  task send_wait(ick_pkt packet, int lane = 0);
    env.send(packet, lane);
    env.wait_sent();
    env.cycles(8);
  endtask

  task idle_wait(int limit = 100000);
    int n = 0;
    env.wait_sent();
    while (model.awaited[0].size() > 0 || model.awaited[1].size() > 0 ||
           model.to_grant[0].size() > 0 || model.to_grant[1].size() > 0) begin
      env.cycles(1);
      if (++n > limit) begin
        check(0, "admitted packets were not granted");
        break;
      end
    end
    env.cycles(8);
  endtask

  function longint drops(int q, int cause);
    return model.drop_count[q][cause];
  endfunction

  function longint cause_drops(int cause);
    longint total = 0;
    for (int q = 0; q < NQ; q++) total += drops(q, cause);
    return total;
  endfunction

  function int drop_addr(int q, int cause);
    return R_DROP_COUNT + DROP_STRIDE * q + 4 * cause;
  endfunction

  task read_drop_counts(int q);
    for (int c = C_INVALID; c <= C_LANE; c++) apb.read_check(drop_addr(q, c));
  endtask

  // Random SCHED value, with quanta from 0 to 64. Where tb_top binds the
  // dequeue bound (two ports, one class) quanta start at the longest packet,
  // because the bound allows a single refill to restore a deficit.
  function bit [31:0] random_sched();
    return $urandom_range(7) | ($urandom_range(64) << 8);
  endfunction

  function int zero_quanta();
    int n = 0;
    for (int q = 0; q < num_queues; q++) n += model.quantum[q] == 0;
    return n;
  endfunction

  // Holds every port's credits from the start so that queues fill
  task start_held();
    env.credit_hold = 16'hFFFF;
    env.start();
  endtask

  // ===========================================================================
  // Selector
  // ===========================================================================
  task run(string name);
    $display("[test] %s, NUM_CELLS %0d, DESC_PER_POOL %0d, NUM_PORTS %0d, NUM_CLASSES %0d", name,
             env.sizes.num_cells, env.sizes.desc_per_pool, num_ports, num_classes);
    if (progress_test(name)) begin
      progress_run(name);
      return;
    end
    if (!full_geometry() && !(name inside {"small_stress", "small_stress_reset", "small_unicast_flood",
                                           "small_full_queue", "small_numbering", "small_deficit"}))
      $fatal(1, "test %s runs only with %0d ports and %0d classes", name, NP, NC);
    case (name)
      "smoke":                    smoke();
      "full_rate":                full_rate();
      "dt_occupancy":             dt_occupancy();
      "study_sweep":              study_sweep();
      "policies":                 policies();
      "lossless_zero_drop":       lossless_zero_drop();
      "lossless_headroom_short":  lossless_headroom_short();
      "lossless_lane_wait":       lossless_lane_wait();
      "multicast_sweep":          multicast_sweep();
      "grant_continuity":         grant_continuity();
      "grant_continuity_unicast": grant_continuity_unicast();
      "scheduler_shares":         scheduler_shares();
      "scheduler_idle_pick":      scheduler_idle_pick();
      "scheduler_dwrr":           scheduler_dwrr();
      "sched_zero_quantum":       sched_zero_quantum();
      "dt_dwrr":                  dt_dwrr();
      "multicast_accept_rate":    multicast_accept_rate();
      "cover_closure":            cover_closure();
      "corner_free_realloc":      corner_free_realloc();
      "corner_last_pointer":      corner_last_pointer();
      "corner_lower_threshold":   corner_lower_threshold();
      "corner_xon_dequeue":       corner_xon_dequeue();
      "corner_reset_nonempty":    corner_reset_nonempty();
      "corner_one_cell_two_lanes": corner_one_cell_two_lanes();
      "reset_core_traffic":       reset_core_traffic();
      "reset_apb_transfer":       reset_apb_transfer();
      "reset_first_cycle":        reset_first_cycle();
      "registers_map":            registers_map();
      "registers_commit":         registers_commit();
      "registers_live":           registers_live();
      "registers_counters":       registers_counters();
      "registers_pause":          registers_pause();
      "random_start":             random_start();
      "review_reset_multicast":   review_reset_multicast();
      "review_bank_backpressure": review_bank_backpressure();
      "review_credit_burst":      review_credit_burst();
      "review_collisions":        review_collisions();
      "review_lane_skew":         review_lane_skew();
      "review_order_36":          review_order_36();
      "review_buffer_full_mcast": review_buffer_full_mcast();
      "review_commit_headroom":   review_commit_headroom();
      "review_desc_pause":        review_desc_pause();
      "small_stress":             small_stress(0);
      "small_stress_reset":       small_stress(1);
      "small_unicast_flood":      small_unicast_flood();
      "small_full_queue":         small_full_queue();
      "small_numbering":          small_numbering();
      "small_deficit":            small_deficit();
      "yield_full_rate":          yield_full_rate();
      "yield_below_rate":         yield_below_rate();
      "yield_over_long":          yield_over_rate("yield_over_long", 0);
      "yield_over_mcast":         yield_over_rate("yield_over_mcast", 1);
      "yield_commit":             yield_commit();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask

  // ===========================================================================
  // Smoke
  // ===========================================================================
  task smoke();
    env.start();
    send_wait(pkt(1, 16'h0001, 0));
    send_wait(pkt(3, 16'h0002, 1, 2), 1);
    send_wait(pkt(36, 16'h8000, 7, 15));
    send_wait(pkt(2, 16'h00F0, 2, 4));
    send_wait(pkt(5, 16'hFFFF, 3, 9), 1);
    env.send(pkt(1, 16'h0003, 4, 1), 0);
    env.send(pkt(4, 16'h0003, 4, 2), 1);
    env.send(pkt(0, 16'h0001, 0, 1), 0);
    env.send(pkt(1, 16'h0000, 0, 1), 1);
    env.send(pkt(37, 16'h0004, 0, 1), 0);
    env.wait_sent();
    env.drain();
    apb.read_check(R_INVALID_COUNT);
    apb.read_check(R_FREE_CELLS);
    apb.read_check(R_ERROR);
    read_drop_counts(0);
    read_drop_counts(2 * NC);
    check(drops(0, C_INVALID) == 1 && drops(2 * NC, C_INVALID) == 1,
          "invalid packets not counted once in the INVALID drop counter of their queues");
    check(model.decisions == 10, $sformatf("%0d decisions, expected 10", model.decisions));
    check(model.invalid_count == 3, $sformatf("%0d invalid packets, expected 3", model.invalid_count));
    finish(0);
  endtask

  // ===========================================================================
  // Full rate
  // ===========================================================================
  task full_rate();
    real enq0, enq1, deq0, deq1;
    start_held();
    env.traffic.mode            = T_SATURATE;
    env.traffic.same_queue_prob = 0.2;
    env.cycles(env.sizes.num_cells / 3);
    env.credit_hold = 0;
    env.cycles(200);
    env.measure(1);
    env.cycles(3000);
    env.measure(0);
    enq0 = env.percent(env.enq_busy[0]);
    enq1 = env.percent(env.enq_busy[1]);
    deq0 = env.percent(env.deq_busy[0]);
    deq1 = env.percent(env.deq_busy[1]);
    $display("[full_rate] busy over %0d cycles: enqueue %0.2f%% %0.2f%%, dequeue %0.2f%% %0.2f%%",
             env.window_cycles, enq0, enq1, deq0, deq1);
    check(env.enq_busy[0] == env.window_cycles && env.enq_busy[1] == env.window_cycles,
          "an enqueue lane idled");
    check(env.deq_busy[0] == env.window_cycles && env.deq_busy[1] == env.window_cycles,
          "a dequeue lane idled");
    finish();
  endtask

  // ===========================================================================
  // Dynamic threshold occupancy
  // ===========================================================================
  task dt_occupancy();
    int codes [3] = '{1, 2, 3};
    int sizes [3] = '{1, 3, 5};
    env.start();
    shared_size(640);
    foreach (codes[a])
      foreach (sizes[k]) begin
        int s = sizes[k];
        real alpha = 2.0 ** (codes[a] - 2);
        real expect_q = alpha * 640.0 / (1.0 + alpha * s);
        real sum [NP];
        int  samples = 0;
        for (int p = 0; p < s; p++) policy(p * NC, P_DYNAMIC, codes[a]);
        env.commit();
        env.traffic = new();
        env.traffic.mode = T_SATURATE;
        for (int p = 0; p < s; p++) env.traffic.targets.push_back(p * NC);
        foreach (env.mac_period[p]) env.mac_period[p] = 8;
        env.cycles(1500);
        foreach (sum[p]) sum[p] = 0;
        repeat (800) begin
          env.cycles(1);
          for (int p = 0; p < s; p++) sum[p] += model.visible.q[p * NC];
          samples++;
        end
        for (int p = 0; p < s; p++) begin
          real seen = sum[p] / samples;
          $display("[dt_occupancy] alpha %0.2f S %0d queue %0d: measured %0.2f expected %0.2f",
                   alpha, s, p * NC, seen, expect_q);
          check(seen >= expect_q - 2.0 && seen <= expect_q + 2.0,
                $sformatf("alpha %0.2f S %0d queue %0d occupancy %0.2f, expected %0.2f", alpha, s,
                          p * NC, seen, expect_q));
        end
        env.drain();
        foreach (env.mac_period[p]) env.mac_period[p] = 1;
      end
    finish();
  endtask

  // ===========================================================================
  // Study sweep
  // ===========================================================================
  // Time is scaled so that an ingress port and an egress port both carry one
  // cell per four cycles; load 0.8 is then the on fraction of every source.
  task study_sweep();
    int queues [$];
    env.start();
    shared_size(640);
    for (int p = 0; p < NP; p++) begin
      queues.push_back(p * NC);
      queues.push_back(p * NC + 1);
    end
    for (int code = 0; code < 8; code++) begin
      longint admitted_hot = 0, admitted_cold = 0, dropped_hot = 0, dropped_cold = 0;
      longint admitted_prior [NQ];
      longint dropped_prior [NQ];
      foreach (queues[i]) policy(queues[i], P_DYNAMIC, code);
      env.commit();
      foreach (admitted_prior[q]) begin
        admitted_prior[q]  = model.admit_pkts[q];
        dropped_prior[q] = drops(q, C_QUEUE) + drops(q, C_SHARED);
      end
      env.traffic = new();
      env.traffic.mode         = T_ONOFF;
      env.traffic.load         = 0.8;
      env.traffic.burst_cells  = 100.0;
      env.traffic.frame_cycles = 4.0;
      env.traffic.cell_cycles  = 4.0;
      env.traffic.len_min      = 1;
      env.traffic.len_max      = 3;
      env.traffic.targets      = queues;
      env.traffic.hot_ports    = 4;
      env.traffic.hot_frac     = 0.5;
      foreach (env.mac_period[p]) env.mac_period[p] = 4;
      env.cycles(3000);
      env.drain();
      foreach (queues[i]) begin
        int q = queues[i];
        longint d = drops(q, C_QUEUE) + drops(q, C_SHARED) - dropped_prior[q];
        if (q / NC < 4) begin
          admitted_hot  += model.admit_pkts[q] - admitted_prior[q];
          dropped_hot += d;
        end else begin
          admitted_cold  += model.admit_pkts[q] - admitted_prior[q];
          dropped_cold += d;
        end
        read_drop_counts(q);
      end
      $display("[study_sweep] alpha 2^%0d: hot queues admitted %0d dropped %0d, other queues admitted %0d dropped %0d",
               code - 2, admitted_hot, dropped_hot, admitted_cold, dropped_cold);
    end
    finish(0);
  endtask

  // ===========================================================================
  // Policies at their boundaries, then random policies
  // ===========================================================================
  task boundary(string label, int q, int count, int len, int exp_admit, int exp_cause, int exp_drops,
                int prio = 0);
    longint admitted = model.admit_pkts[q];
    longint dropped  = drops(q, exp_cause);
    repeat (count) env.send(pkt(len, 16'h1 << (q / NC), q % NC, 0, prio), 0);
    idle_wait();
    $display("[policies] %s: admitted %0d, cause %0d drops %0d", label, model.admit_pkts[q] - admitted,
             exp_cause, drops(q, exp_cause) - dropped);
    check(model.admit_pkts[q] - admitted == exp_admit,
          $sformatf("%s admitted %0d, expected %0d", label, model.admit_pkts[q] - admitted, exp_admit));
    check(drops(q, exp_cause) - dropped == exp_drops,
          $sformatf("%s cause %0d drops %0d, expected %0d", label, exp_cause, drops(q, exp_cause) - dropped, exp_drops));
    read_drop_counts(q);
  endtask

  // Core reset with every credit held, so that no queue drains
  task fresh();
    env.credit_hold = 16'hFFFF;
    env.core_reset();
    env.wait_init();
  endtask

  task policies();
    start_held();

    // complete sharing against SHARED_SIZE 50
    shared_size(50);
    env.commit();
    boundary("sharing", 0, 55, 1, 50, C_SHARED, 5);

    // partitioning ignores the shared pool
    fresh();
    shared_size(10);
    policy(8, P_PARTITION, 2, 0, 20);
    env.commit();
    boundary("partition", 8, 25, 1, 20, C_QUEUE, 5);

    // maximum length, by length and by room
    fresh();
    shared_size(200);
    policy(16, P_MAXLEN, 2, 0, 20);
    env.commit();
    boundary("max length", 16, 3, 8, 2, C_QUEUE, 1);
    fresh();
    shared_size(15);
    policy(16, P_MAXLEN, 2, 0, 20);
    env.commit();
    boundary("max length shared", 16, 25, 1, 15, C_SHARED, 10);

    // minimum allocation admits up to MIN whatever the pool
    fresh();
    shared_size(5);
    policy(24, P_MINALLOC, 2, 10, 20);
    env.commit();
    boundary("min allocation", 24, 25, 1, 10, C_SHARED, 15);

    // dynamic threshold, alpha 1: Q + n <= 40 - Q
    fresh();
    shared_size(40);
    policy(32, P_DYNAMIC, 2, 0);
    env.commit();
    boundary("dynamic", 32, 25, 1, 20, C_QUEUE, 5);
    fresh();
    shared_size(40);
    policy(32, P_DYNAMIC, 2, 0);
    env.commit();
    boundary("dynamic four cells", 32, 7, 4, 5, C_QUEUE, 2);

    // dynamic threshold with M - SH negative: only MIN admits
    fresh();
    shared_size(60);
    policy(40, P_DYNAMIC, 7, 3);
    env.commit();
    boundary("fill", 0, 50, 1, 50, C_SHARED, 0);
    shared_size(30);
    env.commit();
    boundary("dynamic negative", 40, 5, 1, 3, C_QUEUE, 2);

    // packet checks ahead of the policies
    fresh();
    apb.write(R_GROUP_LIMIT, 10);
    env.commit();
    boundary("ingress", 48, 15, 1, 10, C_INGRESS, 5);
    fresh();
    apb.write(R_DESC_RESERVE, env.sizes.usable_descs - 5);
    env.commit();
    boundary("descriptors", 56, 8, 1, 5, C_DESC, 3);
    fresh();
    boundary("buffer", 64, env.sizes.num_cells / 4 + 3, 4, env.sizes.num_cells / 4, C_BUFFER, 3);
    apb.write(R_DESC_RESERVE, env.sizes.usable_descs);
    apb.write(R_GROUP_LIMIT, 0);
    env.commit();
    boundary("buffer first", 64, 2, 1, 0, C_BUFFER, 2);

    // lossless: shared, then headroom, then HEADROOM drops, whatever the queue limit
    fresh();
    shared_size(env.sizes.num_cells - 10);
    apb.write(R_LOSSLESS, 8'h02);
    apb.write(R_GROUP_LIMIT + 16 * 1, 4);
    apb.write(R_HEADROOM_LIMIT + 16 * 1, 4);
    apb.write(R_HEADROOM_SIZE, 4);
    policy(72, P_PARTITION, 2, 0, 2);
    env.commit();
    boundary("lossless", 72, 10, 1, 8, C_HEADROOM, 2, 1);
    check(model.counts.hr == 4 && model.counts.gs[1] == 4, "lossless charges not split 4 and 4");

    // random policies per queue
    fresh();
    shared_size(env.sizes.num_cells / 2);
    for (int q = 0; q < NQ; q++) begin
      int code = $urandom_range(7);
      policy(q, code, $urandom_range(7), (code == P_MINALLOC || code == P_DYNAMIC) ? $urandom_range(8) : 0,
             (code == P_PARTITION) ? $urandom_range(12, 4) : $urandom_range(60, 4));
    end
    for (int q = 0; q < NQ; q++) apb.write(R_SCHED + 16 * q, random_sched());
    $display("[policies] random levels with %0d queues at a quantum of 0", zero_quanta());
    env.commit();
    check(!model.commit_refused, "random policy set refused");
    env.credit_hold = 0;
    env.gap_prob           = '{0.1, 0.1};
    env.grant_ready_prob   = '{0.9, 0.6};
    env.traffic.mode       = T_BERNOULLI;
    env.traffic.load       = 1.0;
    env.traffic.len_min    = 1;
    env.traffic.len_max    = 8;
    env.traffic.mcast_prob = 0.2;
    foreach (env.mac_period[p]) env.mac_period[p] = 12;
    env.cycles(5000);
    finish();
  endtask

  // ===========================================================================
  // Lossless priorities without drops
  // ===========================================================================
  // Frames one port starts in d plus 8 cycles, a cell each, and one longest
  // packet. Integers keep the ceiling exact.
  function int headroom_cells(int d);
    int frame_work = 8 * (MIN_FRAME_BYTES + WIRE_EXTRA_BYTES) * CORE_MHZ;
    return ((d + 8) * LINE_MBPS + frame_work - 1) / frame_work + MAX_LEN;
  endfunction

  // Copies per group in the pause response, NUM_PORTS per packet
  function int response_copies(int d);
    return (headroom_cells(d) - MAX_LEN + 1) * NP;
  endfunction

  task lossless_setup(int groups, int desc_margin, bit commit = 1, int limit_cells = -1);
    if (limit_cells < 0) limit_cells = headroom_cells(PAUSE_D);
    apb.write(R_LOSSLESS, 8'h08);
    apb.write(R_GROUP_LIMIT + 16 * 3, 150);
    apb.write(R_HEADROOM_LIMIT + 16 * 3, limit_cells);
    apb.write(R_XOFF + 16 * 3, 150);
    apb.write(R_XON + 16 * 3, 100);
    apb.write(R_HEADROOM_SIZE, groups * limit_cells);
    shared_size(env.sizes.num_cells - groups * limit_cells);
    apb.write(R_SHARED_XOFF_M, 2 * groups * limit_cells);
    apb.write(R_SHARED_XON_M, 3 * groups * limit_cells);
    apb.write(R_DESC_RESERVE, desc_margin);
    apb.write(R_DESC_XOFF_M, desc_margin + 64);
    apb.write(R_DESC_XON_M, desc_margin + 128);
    if (commit) env.commit();
  endtask

  function ick_traffic lossless_source(bit [15:0] src, bit [15:0] dst, int len_max);
    ick_traffic t = new();
    t.mode       = T_BERNOULLI;
    t.load       = 1.0;
    t.src_mask   = src;
    t.dst_mask   = dst;
    t.class_mask = 8'h08;
    t.len_min    = 1;
    t.len_max    = len_max;
    return t;
  endfunction

  // Lossy class 0 traffic of ports 8 to 15 at full rate
  function ick_traffic lossy_flood(bit [15:0] dst, int len_max, int copies);
    ick_traffic t = new();
    t.mode       = T_SATURATE;
    t.src_mask   = 16'hFF00;
    t.dst_mask   = dst;
    t.class_mask = 8'h01;
    t.len_max    = len_max;
    if (copies > 1) begin
      t.mcast_prob = 1.0;
      t.mcast_min  = copies;
      t.mcast_max  = copies;
    end
    return t;
  endfunction

  // Back-to-back frames at 25GbE. Minimum frames whose last one before the
  // pause reaction is a longest packet, or longest packets only.
  function ick_traffic line_rate_source(bit [15:0] src, bit [15:0] dst, bit longest);
    ick_traffic t = lossless_source(src, dst, longest ? MAX_LEN : 1);
    t.len_min      = longest ? MAX_LEN : 1;
    t.line_rate    = 1;
    t.last_longest = !longest;
    t.env          = env;
    return t;
  endfunction

  // Lossless ports 0 and 1 at priority 3 into ports 0 to 3
  function longint lossless_cause_drops(int cause);
    longint total = 0;
    for (int p = 0; p < 4; p++) total += drops(p * NC + 3, cause);
    return total;
  endfunction

  task read_lossless_drops();
    for (int p = 0; p < 4; p++) begin
      apb.read_check(drop_addr(p * NC + 3, C_HEADROOM));
      apb.read_check(drop_addr(p * NC + 3, C_DESC));
      apb.read_check(drop_addr(p * NC + 3, C_LANE));
    end
  endtask

  // Credits held, so nothing leaves and every cell sent after pause rises
  // lands in the headroom. Returns the highest GH of the two groups.
  task held_episode(string label, ick_traffic sender, output int peak, input bit [15:0] hold = 16'hFFFF);
    int groups [2] = '{0 * NC + 3, 1 * NC + 3};
    int n = 0;
    peak = 0;
    env.credit_hold = hold;
    env.traffic = sender;
    while (!(env.vif.pause[groups[0]] && env.vif.pause[groups[1]])) begin
      env.cycles(1);
      if (++n > 40000) begin
        check(0, $sformatf("%s: pause did not rise on both groups", label));
        break;
      end
    end
    repeat (PAUSE_D + 200) begin
      env.cycles(1);
      foreach (groups[i]) if (model.visible.gh[groups[i]] > peak) peak = model.visible.gh[groups[i]];
    end
    $display("[lossless] %s: pause after %0d cycles, headroom peak %0d cells of %0d per group, lossless drops %0d",
             label, n, peak, model.active.headroom_limit[3], model.lossless_drops);
  endtask

  task lossless_zero_drop();
    int limit_cells = headroom_cells(PAUSE_D);
    int groups = 2;
    string names [2] = '{"minimum frames", "longest packets"};
    int frame_work = 8 * (MIN_FRAME_BYTES + WIRE_EXTRA_BYTES) * CORE_MHZ;
    int pause_rise = 5;
    int expected_peak [2];

    // m_pause rises 5 cycles after the packet that crosses XOFF is accepted
    // (decided in t + 3, counted from t + 4). The port starts frames for D more
    // cycles, the last one longest. A longest packet outlasts D, so only the
    // crossing one is in the headroom.
    expected_peak[0] = (PAUSE_D + pause_rise) * LINE_MBPS / frame_work - 1 + MAX_LEN;
    expected_peak[1] = MAX_LEN;
    $display("[lossless] headroom limit %0d cells for a %0d-cycle pause response", limit_cells, PAUSE_D);
    check(headroom_cells(1000) == 130, $sformatf("headroom limit for D = 1000 is %0d, not 130", headroom_cells(1000)));
    start_held();
    lossless_setup(groups, groups * (headroom_cells(PAUSE_D) - MAX_LEN + 1));

    for (int longest = 0; longest < 2; longest++) begin
      int peak;

      // worst-case senders with nothing draining
      held_episode(names[longest], line_rate_source(16'h0003, 16'h000F, longest), peak);
      check(peak == expected_peak[longest],
            $sformatf("%s reached %0d headroom cells, expected %0d", names[longest], peak, expected_peak[longest]));

      // lossless alone into four slow ports
      env.credit_hold = 0;
      foreach (env.mac_period[p]) env.mac_period[p] = 40;
      env.cycles(5000);

      // beside a lossy complete-sharing flood
      apb.write(R_SHARED_WM, 0);
      apb.write(R_HEADROOM_WM, 0);
      apb.write(R_DESC_WM, 0);
      env.extra.push_back(lossy_flood(16'hFFFF, 6, 1));
      env.cycles(6000);
      env.extra.delete();
      env.drain();
      $display("[lossless] %s after the shared flood: lossless drops %0d, shared watermark %0d, headroom watermark %0d",
               names[longest], model.lossless_drops, model.mark_sh, model.mark_hr);
      check(model.mark_sh > env.sizes.num_cells - groups * limit_cells - 2 * groups * limit_cells - MAX_LEN,
            "the lossy flood did not fill the shared pool");

      // beside a lossy multicast flood that takes descriptors
      apb.write(R_HEADROOM_WM, 0);
      env.traffic = line_rate_source(16'h0003, 16'h000F, longest);
      foreach (env.mac_period[p]) env.mac_period[p] = 40;
      env.extra.push_back(lossy_flood(16'hFFFF, 1, 16));
      env.cycles(6000);
      env.extra.delete();
      env.drain();
      $display("[lossless] %s after the multicast flood: lossless drops %0d, descriptor watermark %0d of %0d, headroom watermark %0d",
               names[longest], model.lossless_drops, model.mark_desc, env.sizes.usable_descs, model.mark_hr);
    end

    read_lossless_drops();
    check(model.lossless_drops == 0, $sformatf("%0d lossless packets dropped", model.lossless_drops));
    check(lossless_cause_drops(C_HEADROOM) + lossless_cause_drops(C_DESC) + lossless_cause_drops(C_LANE) == 0,
          "lossless headroom, descriptor or busy-lane drops");
    finish();
  endtask

  // The same worst-case sender against the limit sized for 13.44 cycles per
  // frame (a 500 MHz clock) must lose packets, or the test above proves nothing.
  task lossless_headroom_short();
    int short_cells = 111;
    int peak;
    longint headroom_drops;
    start_held();
    lossless_setup(2, 2 * (headroom_cells(PAUSE_D) - MAX_LEN + 1), 1, short_cells);
    held_episode("short headroom", line_rate_source(16'h0003, 16'h000F, 0), peak);
    read_lossless_drops();
    headroom_drops = lossless_cause_drops(C_HEADROOM);
    $display("[lossless] headroom of %0d cells: %0d lossless packets dropped, %0d HEADROOM drops at the lossless queues",
             short_cells, model.lossless_drops, headroom_drops);
    check(model.lossless_drops > 0 && headroom_drops > 0, "no lossless drop with the short headroom");
    finish();
  endtask

  // Lossy 12-copy packets share both lanes with the lossless senders. While a
  // priority is lossless they are dropped rather than hold a lane, so the
  // lossless descriptors are not held up behind them and the headroom for D
  // holds.
  task lossless_lane_wait();
    int peak;
    ick_traffic flood = lossy_flood(16'hFFF0, 1, 12);
    start_held();
    lossless_setup(2, 2 * (headroom_cells(PAUSE_D) - MAX_LEN + 1));
    env.extra.push_back(flood);
    held_episode("lane wait", line_rate_source(16'h0003, 16'h000F, 0), peak, 16'h000F);
    env.extra.delete();
    read_lossless_drops();
    check(model.lossless_drops == 0, $sformatf("%0d lossless packets dropped behind the multicast flood", model.lossless_drops));
    check(peak <= headroom_cells(PAUSE_D), $sformatf("headroom peak %0d cells", peak));
    env.wait_sent();
    env.cycles(8);
    for (int p = 0; p < NP; p++) apb.read_check(drop_addr(p * NC, C_LANE));
    corner_seen("lossless_lane_wait", "lossy packets dropped at a lane holding half its record slots", model.lossy_yields);
    finish();
  endtask

  // ===========================================================================
  // Multicast sweep
  // ===========================================================================
  task multicast_sweep();
    real probs [3] = '{0.1, 0.5, 1.0};
    int  sizes [3] = '{2, 5, 16};
    env.start();
    foreach (probs[i])
      foreach (sizes[j]) begin
        longint prior = model.dequeued_cells;
        env.traffic = new();
        env.traffic.mode       = T_BERNOULLI;
        env.traffic.load       = 0.9;
        env.traffic.len_min    = 1;
        env.traffic.len_max    = 6;
        env.traffic.mcast_prob = probs[i];
        env.traffic.mcast_min  = sizes[j];
        env.traffic.mcast_max  = sizes[j];
        env.gap_prob         = '{0.2, 0.3};
        env.grant_ready_prob = '{0.8, 0.7};
        foreach (env.mac_period[p]) env.mac_period[p] = $urandom_range(4, 1);
        env.cycles(1500);
        env.drain();
        $display("[multicast_sweep] probability %0.1f size %0d: %0d copies' cells dequeued",
                 probs[i], sizes[j], model.dequeued_cells - prior);
      end
    finish(0);
  endtask

  // ===========================================================================
  // Acceptance of 16-copy packets
  // ===========================================================================
  // Each packet needs 16 queue appends at two per cycle, so the lanes together
  // accept one packet per 8 cycles. Credits are held so that nothing drains.
  // The window takes half the descriptors' worth of packets, which leaves room
  // for the packets taken into the record buffers before it.
  task multicast_accept_rate();
    longint window = (env.sizes.usable_descs / 16 < 1500) ? (env.sizes.usable_descs / 16) * 4 : 6000;
    longint accepted;
    longint expected;
    longint dropped = 0;
    start_held();
    env.traffic.mode       = T_SATURATE;
    env.traffic.mcast_prob = 1.0;
    env.traffic.mcast_min  = 16;
    env.traffic.mcast_max  = 16;
    env.cycles(200);
    env.measure(1);
    env.cycles(window);
    env.measure(0);
    env.traffic.mode = T_OFF;
    accepted = env.enq_busy[0] + env.enq_busy[1];
    expected = env.window_cycles / 8;
    for (int q = 0; q < NQ; q++) for (int c = C_INVALID; c <= C_LANE; c++) dropped += drops(q, c);
    $display("[multicast_accept_rate] %0d packets accepted in %0d cycles, %0d expected, %0d drops",
             accepted, env.window_cycles, expected, dropped);
    check(dropped == 0, "16-copy packets dropped inside the window");
    check(accepted >= expected - expected / 50 - 2 && accepted <= expected + expected / 50 + 2,
          $sformatf("%0d 16-copy packets accepted in %0d cycles, expected %0d", accepted, env.window_cycles, expected));
    finish();
  endtask

  // ===========================================================================
  // Grant continuity
  // ===========================================================================
  task grant_continuity();
    grant_gaps("grant_continuity", 0.3);
  endtask

  // Unicast packets need one queue append each, which never falls behind the
  // two grant lanes, so no gap is allowed at all here.
  task grant_continuity_unicast();
    grant_gaps("grant_continuity_unicast", 0.0);
  endtask

  task grant_gaps(string name, real mcast_prob);
    env.start();
    model.check_grant_gaps = 1;
    env.traffic.mode       = T_SATURATE;
    env.traffic.len_min    = 1;
    env.traffic.len_max    = 8;
    env.traffic.mcast_prob = mcast_prob;
    foreach (env.mac_period[p]) env.mac_period[p] = 1;
    env.cycles(4000);
    env.traffic.len_max    = 1;
    env.cycles(2000);
    $display("[%s] %0d gaps between grants", name, model.grant_gap_count);
    finish();
  endtask

  // ===========================================================================
  // Scheduler shares
  // ===========================================================================
  // Port 0 holds three backlogged classes: two share level 1 with quanta 48
  // and 16 and one waits at level 2. The level 1 share is only printed here,
  // and scheduler_dwrr checks it against the model.
  task scheduler_shares();
    longint cells [NC];
    real share;
    start_held();
    apb.write(R_SCHED + 16 * 0, 1 | (48 << 8));
    apb.write(R_SCHED + 16 * 1, 1 | (16 << 8));
    apb.write(R_SCHED + 16 * 2, 2 | (64 << 8));
    env.traffic.mode    = T_SATURATE;
    env.traffic.targets = '{0, 1, 2};
    env.traffic.len_max = 4;
    env.cycles(3000);
    env.traffic.mode = T_OFF;
    idle_wait();
    $display("[scheduler_shares] backlog by class %0d %0d %0d", model.counts.q[0], model.counts.q[1], model.counts.q[2]);

    foreach (cells[c]) cells[c] = 0;
    env.mac_period[0]  = 2;
    env.credit_hold[0] = 0;
    repeat (2000) begin
      env.cycles(1);
      for (int i = 0; i < 2; i++)
        if (env.vif.deq_valid[i] && env.vif.deq_port[i] == 0) cells[env.vif.deq_class[i]]++;
    end
    share = real'(cells[0]) / real'(cells[0] + cells[1]);
    $display("[scheduler_shares] cells by class %0d %0d %0d, class 0 share of level 1 %0.3f against a quanta ratio of 0.750",
             cells[0], cells[1], cells[2], share);
    check(model.counts.q[0] > 0 && model.counts.q[1] > 0, "a level 1 queue ran empty");
    check(cells[2] == 0, "level 2 queue served while level 1 was backlogged");
    finish();
  endtask

  // A level 2 packet reaches port 0 first, then a level 1 backlog builds while
  // the port has no credit. Once credits return, level 1 must go first.
  task scheduler_idle_pick();
    longint cells [NC];
    bit first_seen = 0;
    int first_class = -1;
    start_held();
    apb.write(R_SCHED + 16 * 1, 1 | (64 << 8));
    apb.write(R_SCHED + 16 * 2, 2 | (64 << 8));
    send_wait(pkt(1, 16'h0001, 2, 0));
    env.cycles(50);
    repeat (20) env.send(pkt(2, 16'h0001, 1, 1), 0);
    idle_wait();
    env.cycles(300);
    env.credit_hold[0] = 0;
    while (!first_seen) begin
      env.cycles(1);
      for (int i = 0; i < 2; i++)
        if (env.vif.deq_valid[i] && env.vif.deq_port[i] == 0 && !first_seen) begin
          first_seen  = 1;
          first_class = env.vif.deq_class[i];
        end
    end
    $display("[scheduler_idle_pick] first class sent on port 0: %0d", first_class);
    check(first_class == 1, "port 0 sent its level 2 queue ahead of a waiting level 1 queue");
    finish();
  endtask

  // Deficit round robin of section 10.2 over the backlogged queues of one
  // level of a port, from the reset state, until at least `total` cells have
  // been sent. Every queue with packets is taken as ready at every pick.
  int dwrr_lens [NC][$];

  function void dwrr_expect(int quanta [NC], longint total, output longint served [NC]);
    int     deficit [NC];
    int     pointer = 0;
    longint sent    = 0;
    foreach (deficit[c]) begin
      deficit[c] = 0;
      served[c]  = 0;
    end
    while (sent < total) begin
      int pick = -1;
      bit ready = 0;
      for (int k = 0; k < NC; k++) begin
        int c = (pointer + k) % NC;
        if (dwrr_lens[c].size() == 0) continue;
        ready = 1;
        if (deficit[c] > 0) begin
          pick = c;
          break;
        end
      end
      if (!ready) break;
      if (pick < 0) begin
        for (int c = 0; c < NC; c++) if (dwrr_lens[c].size() > 0) deficit[c] += model.refill_cells(quanta[c]);
        continue;
      end
      begin
        int n = dwrr_lens[pick].pop_front();
        deficit[pick] -= n;
        served[pick]  += n;
        sent          += n;
        pointer = (deficit[pick] <= 0) ? (pick + 1) % NC : pick;
      end
    end
  endfunction

  // Port 0 holds two backlogged level 1 queues with quanta 48 and 16. The
  // cells each queue sends must stay within one longest packet and its own
  // quantum of the model's deficit round robin over the same packets.
  task scheduler_dwrr();
    int     quanta [NC] = '{48, 16, 64, 64, 64, 64, 64, 64};
    int     backlog [2] = '{1900, 1100};
    longint cells [NC];
    longint expected [NC];
    longint total = 0;
    bit     done  = 0;
    start_held();
    apb.write(R_SCHED + 16 * 0, 1 | (quanta[0] << 8));
    apb.write(R_SCHED + 16 * 1, 1 | (quanta[1] << 8));
    for (int c = 0; c < 2; c++) begin
      int queued = 0;
      while (queued < backlog[c]) begin
        int len = $urandom_range(MAX_LEN, 1);
        env.send(pkt(len, 16'h0001, c, c), c);
        queued += len;
      end
    end
    idle_wait();
    foreach (dwrr_lens[c]) dwrr_lens[c].delete();
    for (int c = 0; c < 2; c++)
      for (int i = 0; i < model.queue[c].size(); i++) dwrr_lens[c].push_back(model.queue[c][i].len);

    foreach (cells[c]) cells[c] = 0;
    env.mac_period[0]  = 1;
    env.credit_hold[0] = 0;
    while (!done) begin
      env.cycles(1);
      for (int i = 0; i < 2; i++)
        if (env.vif.deq_valid[i] && env.vif.deq_port[i] == 0) begin
          cells[env.vif.deq_class[i]]++;
          total++;
          if (env.vif.deq_eop[i] && total >= 2000) done = 1;
        end
    end
    dwrr_expect(quanta, total, expected);
    for (int c = 0; c < 2; c++) begin
      longint diff = cells[c] - expected[c];
      $display("[scheduler_dwrr] class %0d quantum %0d: %0d cells sent, %0d expected", c, quanta[c], cells[c],
               expected[c]);
      check(diff <= MAX_LEN + quanta[c] && -diff <= MAX_LEN + quanta[c],
            $sformatf("class %0d sent %0d cells, expected %0d within %0d", c, cells[c], expected[c],
                      MAX_LEN + quanta[c]));
    end
    check(model.counts.q[0] > 0 && model.counts.q[1] > 0, "a backlogged queue ran empty");
    finish();
  endtask

  `include "ick_tests_dwrr.svh"
  `include "ick_tests_quantum.svh"
  `include "ick_tests_small.svh"
  `include "ick_tests_progress.svh"
  `include "ick_tests_yield.svh"
  `include "ick_tests_corner.svh"

  // ===========================================================================
  // Corner cases
  // ===========================================================================
  // Prints a corner count and fails the test when the corner never occurred
  function void corner_seen(string test, string event_name, longint count);
    $display("[%s] %s: %0d", test, event_name, count);
    check(count > 0, $sformatf("%s: none in this run", event_name));
  endfunction

  // Fills the buffer to within `room` cells of full while credits are held
  task fill_buffer(int room, int port = 0, int cls = 7, int len = 4);
    int need;
    int n = 0;
    idle_wait();
    need = env.sizes.num_cells - room - model.counts.buf_used;
    while (need > 0) begin
      int l = (need < len) ? need : len;
      env.send(pkt(l, 16'h1 << port, cls, n % NP, 0), n % 2);
      need -= l;
      n++;
      if (env.fifo[0].size() > 8) env.cycles(4);
    end
    idle_wait();
    check(model.counts.buf_used == env.sizes.num_cells - room,
          $sformatf("buffer filled to %0d cells, expected %0d", model.counts.buf_used, env.sizes.num_cells - room));
  endtask

  task corner_free_realloc();
    start_held();
    env.traffic.mode       = T_SATURATE;
    env.traffic.mcast_prob = 1.0;
    env.traffic.mcast_min  = 2;
    env.traffic.mcast_max  = 3;
    env.cycles(env.sizes.num_cells);
    env.credit_hold = 0;
    env.cycles(6000);
    $display("[corner_free_realloc] %0d pointers granted in the earliest cycle after their release, shortest reuse %0d cycles",
             model.fast_reuse, model.reuse_gap);
    check(model.reuse_gap > 0 && model.reuse_gap <= 8, "no pointer was reused soon after its release");
    corner_seen("corner_free_realloc", "multicast cells granted again in the earliest cycle after their release",
                model.mcast_regrant_first);
    finish();
  endtask

  task corner_last_pointer();
    longint g0, g1;
    start_held();
    fill_buffer(1, 0, 7, 4);
    env.credit_hold = 16'hFFFE;
    foreach (env.mac_period[p]) env.mac_period[p] = 4;
    env.traffic.mode     = T_SATURATE;
    env.traffic.dst_mask = 16'h0001;
    env.traffic.class_mask = 8'h01;
    env.cycles(3000);
    g0 = model.lane_grants[0];
    g1 = model.lane_grants[1];
    $display("[corner_last_pointer] grants on lane 0 %0d, lane 1 %0d, shortest reuse %0d cycles after release",
             g0, g1, model.reuse_gap);
    check(model.reuse_gap > 0 && model.reuse_gap <= 8, "no pointer was reused soon after its release");
    corner_seen("corner_last_pointer", "cycles with a cell due on both lanes and one free pointer",
                model.last_pointer_waits);
    finish();
  endtask

  task corner_lower_threshold();
    start_held();
    shared_size(1000);
    policy(1, P_PARTITION, 2, 0, 200);
    env.commit();
    repeat (100) env.send(pkt(1, 16'h0001, 1, 0, 0), 0);
    idle_wait();
    policy(1, P_PARTITION, 2, 0, 50);
    env.commit();
    boundary("lowered maximum", 1, 10, 1, 0, C_QUEUE, 10);
    apb.read_check(R_QUEUE_COUNT + 4 * 1);
    check(model.visible.q[1] == 100, $sformatf("queue 1 holds %0d cells, expected 100", model.visible.q[1]));
    policy(2, P_DYNAMIC, 2, 0);
    env.commit();
    repeat (60) env.send(pkt(1, 16'h0001, 2, 0, 0), 1);
    idle_wait();
    shared_size(100);
    env.commit();
    boundary("lowered pool", 2, 10, 1, 0, C_QUEUE, 10);
    check(model.visible.q[1] == 100 && model.visible.q[2] == 60,
          $sformatf("queues 1 and 2 hold %0d and %0d cells, expected 100 and 60",
                    model.visible.q[1], model.visible.q[2]));
    corner_seen("corner_lower_threshold", "queues left above a lowered limit by a commit", model.lowered_above);
    corner_seen("corner_lower_threshold", "arrivals dropped at a queue above its lowered limit", model.lowered_drops);
    finish();
  endtask

  // A short pause response keeps the group crossing XOFF and XON
  task corner_xon_dequeue();
    env.pause_delay = 20;
    env.start();
    apb.write(R_LOSSLESS, 8'h04);
    apb.write(R_XOFF + 16 * 2, 20);
    apb.write(R_XON + 16 * 2, 19);
    apb.write(R_HEADROOM_LIMIT + 16 * 2, 200);
    apb.write(R_HEADROOM_SIZE, 400);
    shared_size(env.sizes.num_cells - 400);
    env.commit();
    env.traffic.mode       = T_SATURATE;
    env.traffic.src_mask   = 16'h0001;
    env.traffic.dst_mask   = 16'hFFFF;
    env.traffic.class_mask = 8'h04;
    foreach (env.mac_period[p]) env.mac_period[p] = 2;
    env.cycles(5000);

    // One packet a cycle at most, and a pause response longer than a crossing,
    // so decisions of the group still land as its count falls through XON
    env.pause_delay          = 1000;
    env.traffic.mode         = T_BERNOULLI;
    env.traffic.frame_cycles = 1.0;
    env.traffic.cell_cycles  = 1.0;
    env.traffic.load         = 0.9;
    env.cycles(5000);
    $display("[corner_xon_dequeue] %0d XON crossings", model.xon_events);
    check(model.xon_events > 10, "too few XON crossings");
    corner_seen("corner_xon_dequeue", "XON crossings in the cycle a release of the group lands", model.xon_on_release);
    corner_seen("corner_xon_dequeue", "the same with a decision of the group landing too", model.xon_on_release_charge);
    finish();
  endtask

  task corner_reset_nonempty();
    start_held();
    for (int q = 0; q < NQ; q++) env.send(pkt($urandom_range(4, 1), 16'h1 << (q / NC), q % NC, q % NP), q % 2);
    idle_wait();
    for (int q = 0; q < NQ; q++) check(model.visible.q[q] > 0, $sformatf("queue %0d empty prior the reset", q));
    env.core_reset();
    env.wait_init();
    $display("[corner_reset_nonempty] queues holding cells at the reset: %0d", model.queues_held_at_reset);
    corner_seen("corner_reset_nonempty", "resets with every queue holding cells", model.resets_all_queues_held);
    apb.read_check(R_FREE_CELLS);
    apb.read_check(R_BUFFER_USED);
    apb.read_check(R_DESC_USED);
    env.credit_hold = 0;
    env.traffic.mode = T_BERNOULLI;
    env.traffic.len_max = 5;
    env.cycles(3000);
    finish();
  endtask

  // ===========================================================================
  // Resets
  // ===========================================================================
  task reset_core_traffic();
    env.start();
    env.gap_prob         = '{0.3, 0.1};
    env.grant_ready_prob = '{0.7, 0.9};
    env.traffic.mode    = T_BERNOULLI;
    env.traffic.len_max = 8;
    env.traffic.mcast_prob = 0.3;
    foreach (env.mac_period[p]) env.mac_period[p] = 3;
    env.cycles(3000);
    env.core_reset();
    env.wait_init();
    env.cycles(3000);
    env.drain();
    apb.read_check(R_CREDIT_OVERFLOW);
    check(model.credit_flag == 0, "credit overflow after the core reset");
    finish(0);
  endtask

  task reset_apb_transfer();
    bit [31:0] data;
    env.start();
    env.traffic.mode = T_BERNOULLI;
    env.traffic.load = 0.5;
    fork
      apb.write(R_SHARED_SIZE, 1234);
      begin
        @(posedge env.vif.pclk);
        @(posedge env.vif.pclk);
        env.apb_reset();
      end
    join
    env.cycles(20);
    apb.read(R_SHARED_SIZE, data, 0);
    $display("[reset_apb_transfer] SHARED_SIZE after the APB reset: %0d", data);
    check(data == 1234 || data == env.sizes.num_cells, $sformatf("SHARED_SIZE %0d after an abandoned write", data));
    model.shadow.shared_size = data;
    apb.write(R_SHARED_SIZE, env.sizes.num_cells);
    apb.read(R_SHARED_SIZE, data);
    env.cycles(1000);
    finish();
  endtask

  // Port 5 gets no credit from its MAC. The test holds s_credit[5] high
  // through a core reset and for `counted` cycles after rst_n rises, so port 5
  // holds exactly `counted` credits, up to its limit, once initialization ends.
  task reset_with_credits(int counted);
    env.credit_manual = 1;
    env.cycles(1);
    env.vif.rst_n  <= 0;
    env.vif.credit <= 16'h0020;
    env.cycles(8);
    env.vif.rst_n <= 1;
    env.cycles(counted);
    env.vif.credit    <= 16'h0000;
    env.credit_manual = 0;
  endtask

  // Enqueue lanes wait with a request through the reset, so both are accepted
  // in the first cycle of s_enq_ready.
  task first_cycle_access(int counted);
    longint sent = model.port_cells[5];
    int expected = (counted < 32) ? counted : 32;
    for (int i = 0; i < expected + 2; i++) env.send(pkt(1, 16'h0020, 3, 7 + i % 2), i % 2);
    env.cycles(300 + 4 * expected);
    check(model.port_cells[5] - sent == expected,
          $sformatf("port 5 sent %0d cells on %0d credit pulses after rst_n rose, expected %0d",
                    model.port_cells[5] - sent, counted, expected));
    check(model.credit[5] == 0, $sformatf("port 5 still holds %0d credits", model.credit[5]));
    apb.read_check(R_CREDIT_OVERFLOW);
    check(model.credit_flag[5] == (counted > 32), "credit overflow flag of port 5");
  endtask

  task reset_first_cycle();
    bit [31:0] data;
    env.credit_hold = 16'h0020;
    env.init_pins();
    fork
      env.run();
    join_none
    env.send(pkt(2, 16'h0003, 1, 3), 0);
    env.send(pkt(1, 16'h0100, 2, 4), 1);
    fork
      reset_with_credits(3);
      begin
        repeat (2) @(posedge env.vif.pclk);
        env.vif.presetn <= 1;
      end
    join
    apb.expect_error = 1;
    apb.read(R_ID, data);
    apb.expect_error = 0;
    env.wait_init();
    apb.read(R_ID, data);
    idle_wait();
    first_cycle_access(3);

    env.send(pkt(1, 16'h0010, 0, 0), 0);
    env.apb_reset();
    apb.read(R_ID, data, 1, 1);
    check(data == ID_VALUE, "first read after the APB reset");

    // A second reset with credits past the limit of 32
    env.send(pkt(3, 16'h0041, 4, 2), 0);
    env.send(pkt(1, 16'h0002, 5, 9), 1);
    reset_with_credits(40);
    env.wait_init();
    idle_wait();
    first_cycle_access(40);
    finish();
  endtask

  // ===========================================================================
  // Registers
  // ===========================================================================
  task map_addresses(ref int addrs [$]);
    int singles [] = '{R_ID, R_STATUS, R_CONTROL, R_ERROR, R_CREDIT_OVERFLOW, R_FREE_CELLS,
                       R_BUFFER_USED, R_SHARED_USED, R_HEADROOM_USED, R_DESC_USED, R_INVALID_COUNT,
                       R_BUFFER_WM, R_SHARED_WM, R_HEADROOM_WM, R_DESC_WM, R_SHARED_SIZE,
                       R_HEADROOM_SIZE, R_DESC_RESERVE, R_LOSSLESS, R_SHARED_XOFF_M, R_SHARED_XON_M,
                       R_DESC_XOFF_M, R_DESC_XON_M};
    foreach (singles[i]) addrs.push_back(singles[i]);
    for (int r = 0; r < NC; r++) for (int k = 0; k < 4; k++) addrs.push_back('h200 + 16 * r + 4 * k);
    for (int p = 0; p < NP; p++) addrs.push_back('h300 + 4 * p);
    for (int q = 0; q < NQ; q++) for (int k = 0; k < 4; k++) addrs.push_back('h1000 + 16 * q + 4 * k);
    for (int q = 0; q < NQ; q++) begin
      addrs.push_back('h2000 + 4 * q);
      addrs.push_back('h2400 + 4 * q);
      addrs.push_back('h2800 + 4 * q);
    end
    for (int w = 0; w < model.pause_words(); w++) addrs.push_back(R_PAUSE_STATE + 4 * w);
    for (int q = 0; q < NQ; q++) for (int c = C_INVALID; c <= C_LANE; c++) addrs.push_back(drop_addr(q, c));
  endtask

  task registers_map();
    int addrs [$];
    int holes [] = '{'h0014, 'h001C, 'h0038, 'h0050, 'h00FC, 'h0120, 'h01FC, 'h0280, 'h02FC, 'h0340,
                     'h0400, 'h0FFC, 'h1800, 'h1FFC, 'h2200, 'h23FC, 'h2600, 'h2A00, 'h2C10, 'h3000, 'h4000,
                     'h4024, 'h403C, 'h4040, 'h4FE4, 'h5000, 'h5FC0, 'h5FE4, 'h5FFC, 'h6000, 'h8000,
                     'hFFFC};
    bit [31:0] data;
    env.start();

    map_addresses(addrs);
    foreach (addrs[i]) apb.read(addrs[i], data);
    foreach (holes[i]) begin
      apb.read(holes[i], data);
      apb.write(holes[i], 32'hFFFF_FFFF);
    end

    // read-only and write-only words
    apb.write(R_ID, 0);
    apb.write(R_STATUS, 0);
    apb.write(R_FREE_CELLS, 0);
    apb.write(R_QUEUE_COUNT, 5);
    apb.read(R_ID, data);
    apb.read(R_FREE_CELLS, data);
    apb.read(R_CONTROL, data);

    // every writable word with random data and strobes
    foreach (addrs[i]) begin
      int a = addrs[i];
      if (a == R_CONTROL || a < 'h0100 || a >= 'h2000) continue;
      apb.write(a, $urandom, $urandom_range(15));
      apb.read(a, data);
    end

    // sticky flags
    env.send(pkt(0, 16'h0003, 0), 0);
    idle_wait();
    apb.read_check(R_ERROR);
    apb.read_check(R_INVALID_COUNT);
    read_drop_counts(0);
    read_drop_counts(8);
    apb.write(R_CREDIT_LIMIT + 4 * 3, 40);
    env.extra_credit[3] = 60;
    env.cycles(100);
    apb.read_check(R_CREDIT_OVERFLOW);
    check(model.credit_flag[3], "credit overflow flag of port 3 not set");
    apb.write(R_CREDIT_OVERFLOW, 16'h0008);
    apb.read_check(R_CREDIT_OVERFLOW);
    apb.write(R_ERROR, 32'h2);
    apb.read_check(R_ERROR);
    apb.write(R_INVALID_COUNT, 0);
    apb.read_check(R_INVALID_COUNT);
    finish(0);
  endtask

  task registers_commit();
    start_held();
    shared_size(100);
    env.commit();
    apb.read_check(R_ERROR);
    boundary("committed pool", 0, 5, 1, 5, C_SHARED, 0);

    // refused: pool, headroom, minimums and partitions above NUM_CELLS
    shared_size(env.sizes.num_cells - 100);
    apb.write(R_HEADROOM_SIZE, 60);
    policy(9, P_MINALLOC, 2, 20, 50);
    policy(10, P_PARTITION, 2, 0, 30);
    env.commit();
    apb.read_check(R_ERROR);
    check(model.commit_refused, "commit over NUM_CELLS was not refused by the model");
    boundary("pool after refusal", 0, 100, 1, 95, C_SHARED, 5);
    apb.write(R_ERROR, 1);
    apb.read_check(R_ERROR);

    // exactly NUM_CELLS fits
    apb.write(R_HEADROOM_SIZE, 50);
    env.commit();
    apb.read_check(R_ERROR);
    check(!model.commit_refused, "commit of exactly NUM_CELLS refused");
    finish();
  endtask

  task registers_live();
    env.start();
    env.traffic.mode       = T_SATURATE;
    env.traffic.len_max    = 4;
    env.traffic.mcast_prob = 0.2;
    foreach (env.mac_period[p]) env.mac_period[p] = 6;
    for (int round = 0; round < 12; round++) begin
      int m = $urandom_range(env.sizes.num_cells / 2, 64);
      for (int q = 0; q < NQ; q += 7) policy(q, $urandom_range(4), $urandom_range(7), 0, $urandom_range(200, 10));
      shared_size(m);
      env.commit();
      env.cycles($urandom_range(600, 100));
    end
    $display("[registers_live] %0d commits reached the active set", model.commit_changes);
    check(model.commit_changes >= 10, "too few commits landed");
    finish();
  endtask

  task registers_counters();
    env.start();
    shared_size(300);
    for (int q = 0; q < NQ; q++) policy(q, q % 5, q % 8, q % 3, 40 + q % 20);
    env.commit();
    env.traffic.mode       = T_BERNOULLI;
    env.traffic.len_max    = 6;
    env.traffic.mcast_prob = 0.3;
    env.traffic.src_mask   = 16'hFFFF;
    foreach (env.mac_period[p]) env.mac_period[p] = 10;
    env.cycles(5000);
    env.drain();
    for (int q = 0; q < NQ; q++) begin
      read_drop_counts(q);
      apb.read_check(R_QUEUE_WM + 4 * q);
      apb.read_check(R_GROUP_WM + 4 * q);
    end
    apb.read_check(R_BUFFER_WM);
    apb.read_check(R_SHARED_WM);
    apb.read_check(R_HEADROOM_WM);
    apb.read_check(R_DESC_WM);
    apb.write(R_BUFFER_WM, 0);
    apb.write(R_QUEUE_WM + 4 * 5, 0);
    apb.write(R_GROUP_WM + 4 * 9, 0);
    apb.write(drop_addr(3, C_SHARED), 0);
    apb.read_check(R_BUFFER_WM);
    apb.read_check(R_QUEUE_WM + 4 * 5);
    apb.read_check(R_GROUP_WM + 4 * 9);
    read_drop_counts(3);
    check(cause_drops(C_LANE) == 0, "LANE drops while no priority is lossless");

    // busy-lane drops of a lossy 16-copy flood beside a lossless priority
    apb.write(R_LOSSLESS, 8'h80);
    env.commit();
    env.traffic = lossy_flood(16'hFFFF, 1, 16);
    env.cycles(1000);
    env.drain();
    $display("[registers_counters] LANE drops %0d, DESC drops %0d", cause_drops(C_LANE), cause_drops(C_DESC));
    check(cause_drops(C_LANE) > 0, "no LANE drop under the multicast flood");
    for (int q = 0; q < NQ; q++) read_drop_counts(q);
    apb.write(drop_addr(0, C_LANE), 0);
    apb.write(drop_addr(8, C_LANE), 0, 4'h0);
    read_drop_counts(0);
    read_drop_counts(8);
    finish(0);
  endtask

  // Lossless groups on all four pause words cross XOFF and XON while
  // PAUSE_STATE is read
  task registers_pause();
    int lossy_past_xoff = 0;

    env.pause_delay = 40;
    env.start();
    apb.write(R_HEADROOM_SIZE, 1600);
    shared_size(env.sizes.num_cells - 1600);
    for (int r = 2; r <= 5; r += 3) begin
      apb.write(R_XOFF + 16 * r, 40);
      apb.write(R_XON + 16 * r, 24);
      apb.write(R_HEADROOM_LIMIT + 16 * r, 200);
    end
    apb.write(R_LOSSLESS, 8'h24);
    env.commit();
    env.traffic.mode       = T_SATURATE;
    env.traffic.src_mask   = 16'h8421;
    env.traffic.dst_mask   = 16'h00FF;
    env.traffic.class_mask = 8'h25;
    foreach (env.mac_period[p]) env.mac_period[p] = 8;
    read_pause_words(40);

    // Priority 5 lossy, so its groups pass XOFF unpaused, then lossless again
    apb.write(R_LOSSLESS, 8'h04);
    env.commit();
    read_pause_words(40);
    for (int src = 0; src < NP; src += 5) lossy_past_xoff += model.xoff[group_of(src, 5)];
    apb.write(R_LOSSLESS, 8'h24);
    env.commit();
    read_pause_words(40);
    env.drain();
    read_pause_words(1);

    $display("[registers_pause] %0d reads, %0d with a bit set, %0d over a change of their word",
             model.pause_reads, model.pause_reads_set, model.pause_reads_moving);
    $display("[registers_pause] %0d XON crossings, %0d with a dequeue, %0d with a dequeue of the group",
             model.xon_events, model.xon_dequeues, model.xon_own_dequeues);
    check(model.pause_reads_set > 0, "no PAUSE_STATE read returned a set bit");
    check(model.pause_reads_set < model.pause_reads, "every PAUSE_STATE read returned a set bit");
    check(model.pause_reads_moving > 0, "no PAUSE_STATE word changed during a read");
    check(model.xon_own_dequeues > 0, "no XON crossing in a cycle with a dequeue of the group");
    check(lossy_past_xoff > 0, "no lossy priority 5 group past XOFF before the commit");
    finish(0);
  endtask

  task read_pause_words(int rounds);
    repeat (rounds) for (int w = 0; w < model.pause_words(); w++) apb.read_pause(w);
  endtask

  // ===========================================================================
  // Random start state
  // ===========================================================================
  task random_start();
    env.start();
    apb.read_check(R_FREE_CELLS);
    env.traffic.mode       = T_BERNOULLI;
    env.traffic.len_max    = 6;
    env.traffic.mcast_prob = 0.2;
    env.cycles(3000);
    finish();
  endtask

  // ===========================================================================
  // Cover closure across the list
  // ===========================================================================
  // Waits until every other test of this list has a result newer than its
  // log in the run's log folder, then sums the cover tables of their logs. A
  // cover point that no test hit, or a log without a table, fails the test.
  // Only a test marked xfail may end without its table.
  task cover_closure();
    string points = "";
    string script;
    int    rc;
    foreach (model.cov.names[i])
      if (!model.cov.unit_only(model.cov.names[i])) points = {points, " ", model.cov.names[i]};
    script = {
        "dir=\"${OUT:-build/test}/dv/tb\"; ",
        "ids=$(tools/run_tests --list 'dv/tb/*' | awk '{ print ($1 == \"xfail\") ? $3 : $2 }' | grep -vx cover_closure); ",
        "known=$(tools/run_tests --list 'dv/tb/*' | awk '$1 == \"xfail\" { print $3 }'); ",
        "test -n \"$ids\" || { echo '[cover] no test listed'; exit 2; }; ",
        "waited=0; ",
        "for id in $ids; do ",
        "  until [ -f \"$dir/$id.result\" ] && [ -f \"$dir/$id.log\" ] && ! [ \"$dir/$id.log\" -nt \"$dir/$id.result\" ]; do ",
        "    [ $waited -lt 540 ] || { echo \"[cover] no result for $id in $dir\"; exit 3; }; ",
        "    sleep 2; waited=$((waited + 2)); ",
        "  done; ",
        "done; ",
        "for id in $ids; do ",
        "  grep -q '^\\[cover\\] table end' \"$dir/$id.log\" || ",
        "    { if echo \"$known\" | grep -qx \"$id\"; then echo \"[cover] KNOWN $id\"; else echo \"[cover] MISSING $id\"; fi; }; ",
        "  sed -n '/^\\[cover\\] table begin/,/^\\[cover\\] table end/p' \"$dir/$id.log\"; ",
        "done | awk -v points=\"", points, "\" '",
        "  BEGIN { n = split(points, list, \" \"); for (i = 1; i <= n; i++) hits[list[i]] = 0 } ",
        "  $2 == \"MISSING\" { print \"[cover] no cover table in the log of \" $3; bad = 1; next } ",
        "  $2 == \"KNOWN\" { print \"[cover] no cover table in the log of \" $3 \", a known failure\"; next } ",
        "  $2 == \"table\" { next } ",
        "  !($2 in hits) { outside[$2] += $3; next } ",
        "  { hits[$2] += $3 } ",
        "  END { for (i = 1; i <= n; i++) { ",
        "          printf \"[cover] suite %-28s %d\\n\", list[i], hits[list[i]]; ",
        "          if (hits[list[i]] == 0) { print \"[cover] never hit: \" list[i]; bad = 1 } } ",
        "        for (name in outside) printf \"[cover] suite %-28s %d, not required at the top level\\n\", name, outside[name]; ",
        "        exit bad }'"};
    rc = $system(script);
    check(rc == 0, "a cover point of the plan was never hit, or a log holds no cover table");
    finish(0);
  endtask

  // ===========================================================================
  // Review cases
  // ===========================================================================
  int addrs_idle [] = '{R_FREE_CELLS, R_BUFFER_USED, R_SHARED_USED, R_HEADROOM_USED, R_DESC_USED,
                        R_QUEUE_COUNT, R_QUEUE_COUNT + 4 * 127};

  task review_reset_multicast();
    start_held();
    for (int q = 0; q < NQ; q++)
      env.send(pkt($urandom_range(6, 2), (16'h1 << (q / NC)) | 16'h8001, q % NC, q % NP), q % 2);
    idle_wait();
    env.credit_hold = 16'h00FF;
    env.cycles(30);
    env.core_reset();
    env.wait_init();
    foreach (addrs_idle[i]) apb.read_check(addrs_idle[i]);
    env.credit_hold = 0;
    env.traffic.mode       = T_BERNOULLI;
    env.traffic.len_max    = 5;
    env.traffic.mcast_prob = 0.7;
    env.cycles(3000);
    env.drain();
    corner_seen("review_reset_multicast", "multicast cells with some copies gone at the reset", model.stale_at_reset);
    corner_seen("review_reset_multicast", "those pointers granted again to multicast packets", model.stale_regrants);
    corner_seen("review_reset_multicast", "those pointers released again on their last copy", model.stale_releases);
    finish(0);
  endtask

  task review_bank_backpressure();
    int sorted = 64;
    int banks [$];
    start_held();
    fill_buffer(sorted, 15, 7, 4);
    fill_buffer(0, 0, 6, 1);

    // Moves the cells of queue 6 one at a time into one queue per bank.
    for (int i = 0; i < sorted; i++) begin
      longint prior = model.port_cells[0];
      int ptr;
      int n = 0;
      env.extra_credit[0] = 1;
      while (model.port_cells[0] == prior) begin
        env.cycles(1);
        if (++n > 200) break;
      end
      ptr = model.last_cell[0];
      env.cycles(4);
      send_wait(pkt(1, 16'h1 << (1 + ptr % 4), 0, 1, 0));
      idle_wait();
    end
    for (int b = 0; b < 4; b++) begin
      $display("[review_bank_backpressure] bank %0d queue holds %0d cells", b, model.visible.q[(1 + b) * NC]);
      if (model.visible.q[(1 + b) * NC] > 0) banks.push_back(b);
    end
    check(banks.size() > 0, "no pointer was sorted");

    // First the free pointers of one bank, then of at most two
    env.grant_ready_prob = '{0.6, 0.5};
    env.traffic.mode       = T_SATURATE;
    env.traffic.dst_mask   = 16'h7FE0;
    env.traffic.len_max    = 8;
    env.traffic.mcast_prob = 0.3;
    foreach (banks[i]) begin
      if (i >= 2) break;
      env.credit_hold[1 + banks[i]] = 0;
      env.credit_hold[14:5]         = 0;
      env.cycles(2000);
    end
    env.grant_ready_prob = '{1.0, 1.0};
    corner_seen("review_bank_backpressure", "cycles with one lane held and every other free pointer in its bank",
                model.bank_turn_waits);
    finish();
  endtask

  task review_credit_burst();
    longint pairs;
    start_held();
    env.traffic.mode      = T_SATURATE;
    env.traffic.lane_mode = 1;
    env.cycles(1600);
    env.traffic.mode = T_OFF;
    env.wait_sent();
    env.cycles(20);
    env.credit_hold = 0;
    while (!env.vif.deq_valid) env.cycles(1);
    env.cycles(40);
    pairs = model.single_cell_pairs;
    env.measure(1);
    env.cycles(600);
    env.measure(0);
    corner_seen("review_credit_burst", "cycles with two one-cell copies dequeued", model.single_cell_pairs - pairs);
    $display("[review_credit_burst] dequeue busy %0.2f%% %0.2f%% over %0d cycles",
             env.percent(env.deq_busy[0]), env.percent(env.deq_busy[1]), env.window_cycles);
    check(env.deq_busy[0] == env.window_cycles && env.deq_busy[1] == env.window_cycles,
          "a dequeue lane idled with every port backlogged");
    finish();
  endtask

  task review_collisions();
    ick_pkt a, b;
    env.start();
    apb.write(R_LOSSLESS, 8'h04);
    apb.write(R_GROUP_LIMIT + 16 * 2, 4);
    apb.write(R_HEADROOM_LIMIT + 16 * 2, 50);
    apb.write(R_HEADROOM_SIZE, 50);
    shared_size(env.sizes.num_cells - 50);
    shared_size(env.sizes.num_cells - 100);
    policy(1 * NC + 1, P_PARTITION, 2, 0, 3);
    env.commit();
    env.credit_hold = 16'hFFFF;
    env.cycles(100);
    model.record = 1;
    send_wait(pkt(4, 16'h0001, 0, 0, 2));
    a = pkt(3, 16'h0007, 1, 0, 2);
    b = pkt(2, 16'h0007, 1, 5, 0);
    env.send(a, 0);
    env.send(b, 1);
    idle_wait();
    a = model.history[1];
    b = model.history[2];
    check(a.accept_cycle == b.accept_cycle, "the two packets were not accepted together");
    check(a.headroom && a.admit == 16'h0007, "lane 0 packet not charged to headroom at every port");
    check(b.admit == 16'h0005 && b.cause[1] == C_QUEUE, "lane 1 packet not partly admitted");
    model.record = 0;
    env.drain();

    env.traffic.mode       = T_SATURATE;
    env.traffic.targets    = '{1 * NC + 1, 2 * NC + 1};
    env.traffic.mcast_prob = 0.5;
    env.traffic.mcast_min  = 2;
    env.traffic.mcast_max  = 3;
    env.traffic.prio_is_class = 0;
    env.traffic.prio_mask  = 8'h05;
    env.traffic.len_max    = 4;
    env.traffic.same_queue_prob = 0.5;
    foreach (env.mac_period[p]) env.mac_period[p] = 5;
    env.cycles(5000);
    corner_seen("review_collisions", "lane 1 at a queue where lane 0 of its cycle was dropped and admitted elsewhere",
                model.lane0_partial_cross);
    finish();
  endtask

  task review_lane_skew();
    start_held();
    env.traffic.mode      = T_BERNOULLI;
    env.traffic.load      = 1.0;
    env.traffic.lane_mode = 1;
    while (model.counts.buf_used < env.sizes.num_cells * 3 / 4) env.cycles(100);
    env.traffic.mode = T_OFF;
    idle_wait();
    begin
      longint desc_drops = 0;
      for (int q = 0; q < NQ; q++) desc_drops += drops(q, C_DESC);
      $display("[review_lane_skew] buffer %0d of %0d cells, descriptor drops %0d",
               model.counts.buf_used, env.sizes.num_cells, desc_drops);
      check(desc_drops == 0, "descriptor drops with lane-skewed traffic");
    end
    corner_seen("review_lane_skew", "admissions leaving one lane more descriptors than one pool holds", model.lane_over_pool);

    // Lossy multicast up to the descriptor reserve, then lossless copies
    env.drain();
    env.credit_hold = 16'hFFFF;
    apb.write(R_LOSSLESS, 8'h02);
    apb.write(R_DESC_RESERVE, 64);
    env.commit();
    // Sent one at a time, because a lossy packet that finds half its lane's
    // record slots taken is dropped with cause LANE
    repeat (env.sizes.usable_descs / NP + 64) send_wait(pkt(1, 16'hFFFF, 0, 0, 0), 0);
    idle_wait();
    repeat (2) env.send(pkt(1, 16'hFFFF, 1, 1, 1), 1);
    idle_wait();
    check(model.lossy_yields == 0, "lossy packets dropped at a busy lane");
    check(drops(0, C_DESC) > 0, "the lossy flood never reached the reserve");
    check(model.lossless_drops == 0, "lossless packets dropped");
    corner_seen("review_lane_skew", "lossless packets admitted on the reserve", model.desc_reserve_saves);
    finish();
  endtask

  task review_order_36();
    env.start();
    model.record = 1;
    env.send(pkt(36, 16'h0010, 2, 1), 0);
    env.send(pkt(1, 16'h0010, 2, 2), 1);
    env.send(pkt(1, 16'h0010, 2, 3), 1);
    idle_wait();
    check(model.history.size() == 3 && model.history[0].accept_cycle == model.history[1].accept_cycle &&
          model.history[2].accept_cycle == model.history[1].accept_cycle + 1, "accept pattern not as intended");
    foreach (model.history[i]) check(model.history[i].admit == 16'h0010, "a packet was dropped");
    corner_seen("review_order_36", "packets completed after two newer packets of their queue", model.order_overtaken);
    finish();
  endtask

  task review_buffer_full_mcast();
    start_held();
    for (int q = 0; q < NQ; q++) apb.write(R_SCHED + 16 * q, ((q % NC == 7) ? 7 : 0) | (64 << 8));
    for (int p = 0; p < NP; p++) fill_buffer(env.sizes.num_cells * (NP - p - 1) / NP + 2, p, 7, 4);
    fill_buffer(2, 0, 7, 1);
    model.record = 1;
    send_wait(pkt(2, 16'hFFFF, 0, 3));
    idle_wait();
    check(model.history.size() == 1 && model.history[0].admit == 16'hFFFF, "the multicast packet was not admitted everywhere");
    model.record = 0;

    // One credit per port sends the first cell of every copy and holds the
    // second, so the freed first cell is granted again while every copy
    // still has its second cell to send.
    foreach (env.extra_credit[p]) env.extra_credit[p] = 1;
    begin
      int n = 0;
      while (model.visible.free_cells != 1 && n < 1000) begin
        env.cycles(1);
        n++;
      end
    end
    check(model.visible.free_cells == 1, "the first cell of the multicast packet was not freed");
    send_wait(pkt(1, 16'h0001, 1, 4));
    idle_wait();
    corner_seen("review_buffer_full_mcast", "multicast cells granted again before every copy sent the next cell",
                model.mcast_regrant_early);
    env.credit_hold = 0;
    env.traffic.mode       = T_SATURATE;
    env.traffic.class_mask = 8'h01;
    env.cycles(3000);
    finish();
  endtask

  task review_commit_headroom();
    env.start();
    apb.write(R_HEADROOM_SIZE, 300);
    shared_size(env.sizes.num_cells - 300);
    for (int q = 0; q < 8; q++) policy(q * NC, P_MINALLOC, 2, 10, 500);
    env.commit();
    apb.read_check(R_ERROR);
    check(model.commit_refused, "minimums over the headroom were not refused");
    apb.write(R_ERROR, 1);
    for (int q = 0; q < 8; q++) policy(q * NC, P_PARTITION, 2, 0, 10);
    env.commit();
    apb.read_check(R_ERROR);
    check(model.commit_refused, "partitions over the headroom were not refused");
    apb.write(R_ERROR, 1);

    // accepted: pool, headroom and minimums fit
    for (int q = 0; q < 8; q++) policy(q * NC, P_MINALLOC, 2, 10, 500);
    lossless_setup(2, 2 * (headroom_cells(PAUSE_D) - MAX_LEN + 1), 0);
    apb.write(R_HEADROOM_SIZE, 300);
    shared_size(env.sizes.num_cells - 300 - 80);
    env.commit();
    apb.read_check(R_ERROR);
    check(!model.commit_refused, "a configuration that fits was refused");

    // The flood keeps the pool full while a light load keeps the class 0
    // queues of ports 4 to 7 under their minimums, so these admit without
    // shared room.
    begin
      ick_traffic light = new();
      env.extra.push_back(lossy_flood(16'hFF00, 4, 1));
      light.mode       = T_BERNOULLI;
      light.load       = 0.05;
      light.src_mask   = 16'h00F0;
      light.dst_mask   = 16'h00F0;
      light.class_mask = 8'h01;
      light.len_max    = 4;
      env.extra.push_back(light);
    end
    env.traffic = lossless_source(16'h0003, 16'h000F, 8);
    env.traffic.mode = T_ONOFF;
    env.traffic.load = 0.6;
    foreach (env.mac_period[p]) env.mac_period[p] = 30;
    env.cycles(8000);

    // A lossless packet meets a full pool only in the pause response after the
    // pool fills, and only while its on-off source is on. The flood holds
    // pause for good, so each further round stops it until the groups resume
    // and then fills the pool again.
    for (int round = 0; round < 6 && model.headroom_charges == 0; round++) begin
      int waited = 0;
      env.extra[0].mode = T_OFF;
      while (env.vif.pause != 0 && waited++ < 20000) env.cycles(1);
      env.extra[0].mode = T_SATURATE;
      env.cycles(4000);
    end
    $display("[review_commit_headroom] lossless drops %0d, headroom watermark %0d", model.lossless_drops, model.mark_hr);
    check(model.lossless_drops == 0, "lossless packets dropped");
    corner_seen("review_commit_headroom", "lossy admissions on a queue minimum without shared room", model.min_admit_no_room);
    corner_seen("review_commit_headroom", "lossless packets charged to headroom", model.headroom_charges);
    finish();
  endtask

  task review_desc_pause();
    int margin = NP * response_copies(PAUSE_D);
    longint pause_seen = 0;
    $display("[review_desc_pause] descriptor margin %0d of %0d usable", margin, env.sizes.usable_descs);
    start_held();
    apb.write(R_LOSSLESS, 8'h20);
    apb.write(R_DESC_XOFF_M, margin);
    apb.write(R_DESC_XON_M, margin);
    env.commit();
    env.traffic.mode        = T_BERNOULLI;
    env.traffic.load        = 1.0;
    env.traffic.line_rate   = 1;
    env.traffic.class_mask  = 8'h20;
    env.traffic.mcast_prob  = 1.0;
    env.traffic.mcast_min   = 16;
    env.traffic.mcast_max   = 16;
    repeat (100) begin
      env.cycles(100);
      if (env.vif.pause != 0) pause_seen++;
      if (model.verbose)
        $display("[review_desc_pause] cycle %0d: %0d handshakes, %0d descriptors, ready %b, lanes %0d %0d",
                 env.cycle, env.handshakes, model.counts.desc, env.vif.enq_ready, env.fifo[0].size(), env.fifo[1].size());
    end
    $display("[review_desc_pause] pause seen in %0d of 100 samples, descriptors used %0d, lossless drops %0d",
             pause_seen, model.counts.desc, model.lossless_drops);
    check(pause_seen > 0, "pause never rose");
    check(model.lossless_drops == 0, "lossless packets dropped");
    corner_seen("review_desc_pause", "lossless groups paused on the descriptor margin alone", model.desc_only_xoff);
    finish();
  endtask

endclass
