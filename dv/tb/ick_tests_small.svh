// =============================================================================
// ick_tests_small.svh : whole-block stress at small buffer sizes
// =============================================================================

  // ---------------------------------------------------------------------------
  // Round lengths
  // ---------------------------------------------------------------------------
  localparam int SMALL_ROUNDS      = 8;
  localparam int SMALL_ROUND_MIN   = 1500;
  localparam int SMALL_ROUND_MAX   = 4000;
  localparam int SMALL_HOLD_STEP   = 150;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  // Cells that the fit check of a commit sets aside beside the shared pool
  function int small_reserved(int headroom, int codes [NQ], int mins [NQ], int maxes [NQ]);
    int total = headroom;
    for (int q = 0; q < num_queues; q++) begin
      if (codes[q] == P_MINALLOC || codes[q] == P_DYNAMIC) total += mins[q];
      if (codes[q] == P_PARTITION) total += maxes[q];
    end
    return total;
  endfunction

  function int small_take(ref int budget, input int want);
    int got = (want < budget) ? want : budget;
    budget -= got;
    return got;
  endfunction

  // Random policies, thresholds and lossless settings for every queue or
  // about a quarter of them, committed under traffic. Minimums and
  // partitions take at most half the buffer. One set in four reserves nothing
  // for the changed queues, so the pool can reach the whole buffer, and one
  // commit in eight asks for a cell more than the buffer and is refused.
  //
  // Levels are written only with sched set, while no packet is queued. The
  // model checks strict priority against the levels of the cycle in which a
  // packet starts, so a level changed after its pick would be blamed on the
  // scheduler.
  task small_config(bit every_queue, bit sched);
    int       cells = env.sizes.num_cells;
    int       codes [NQ];
    int       alphas [NQ];
    int       mins [NQ];
    int       maxes [NQ];
    bit       changed [NQ];
    bit [7:0] lossless;
    bit       open = $urandom_range(3) == 0;
    int       headroom;
    int       budget;
    int       shared;

    for (int q = 0; q < num_queues; q++) begin
      codes[q]   = model.shadow.policy[q];
      alphas[q]  = model.shadow.alpha[q];
      mins[q]    = model.shadow.min_q[q];
      maxes[q]   = model.shadow.max_q[q];
      changed[q] = every_queue || $urandom_range(3) == 0;
      if (changed[q]) begin
        codes[q] = 0;
        mins[q]  = 0;
      end
    end

    // Lossless priorities and their pools
    lossless = ($urandom_range(3) == 0) ? 8'h00 : 8'($urandom_range(255)) & 8'($urandom_range(255)) & all_classes();
    headroom = (lossless == 0 || open) ? 0 : $urandom_range(cells / 4, cells / 16);
    apb.write(R_LOSSLESS, lossless);
    apb.write(R_HEADROOM_SIZE, headroom);
    for (int r = 0; r < num_classes; r++) begin
      int limit = cells;
      int xoff;
      if (lossless[r]) limit = $urandom_range(cells / 2, cells / 16);
      else if ($urandom_range(3) == 0) limit = $urandom_range(cells / 4, MAX_LEN);
      xoff = $urandom_range(limit, MAX_LEN / 4);
      apb.write(R_GROUP_LIMIT + 16 * r, limit);
      apb.write(R_HEADROOM_LIMIT + 16 * r, lossless[r] ? $urandom_range(headroom, MAX_LEN) : 0);
      apb.write(R_XOFF + 16 * r, xoff);
      apb.write(R_XON + 16 * r, $urandom_range(xoff, 1));
    end
    begin
      int shared_margin = $urandom_range(cells / 8);
      int desc_margin   = $urandom_range(env.sizes.usable_descs / 2);
      apb.write(R_SHARED_XOFF_M, shared_margin);
      apb.write(R_SHARED_XON_M, shared_margin + $urandom_range(cells / 16));
      apb.write(R_DESC_XOFF_M, desc_margin);
      apb.write(R_DESC_XON_M, desc_margin + $urandom_range(num_ports));
      apb.write(R_DESC_RESERVE, $urandom_range(env.sizes.usable_descs / 4));
    end

    // Queue policies within the budget left by the unchanged queues
    budget = cells / 2 - small_reserved(headroom, codes, mins, maxes);
    if (budget < 0) budget = 0;
    for (int q = 0; q < num_queues; q++) begin
      if (!changed[q]) continue;
      codes[q]  = $urandom_range(7);
      alphas[q] = $urandom_range(7);
      maxes[q]  = ($urandom_range(3) == 0) ? cells : $urandom_range(cells / 2, 1);
      if (open && codes[q] inside {P_PARTITION, P_MINALLOC, P_DYNAMIC}) codes[q] = P_MAXLEN;
      if (codes[q] == P_MINALLOC || codes[q] == P_DYNAMIC) mins[q] = small_take(budget, $urandom_range(6));
      if (codes[q] == P_PARTITION) maxes[q] = small_take(budget, $urandom_range(2 * MAX_LEN, 1));
      policy(q, codes[q], alphas[q], mins[q], maxes[q]);
      if (sched) apb.write(R_SCHED + 16 * q, random_sched());
    end

    // Shared pool from what is left
    shared = cells - small_reserved(headroom, codes, mins, maxes);
    if ($urandom_range(7) == 0) shared++;
    else if (!open && $urandom_range(2) == 0) shared -= $urandom_range(shared / 2);
    shared_size(shared);
    env.commit();
    $display("[small] cycle %0d: %0d queues set, lossless %02h, headroom %0d, shared %0d, commit %s, %0d quanta of 0",
             model.cycle, every_queue ? num_queues : small_count(changed), lossless, headroom, shared,
             model.commit_refused ? "refused" : "accepted", zero_quanta());
    if (model.commit_refused) apb.write(R_ERROR, 1);
  endtask

  function int small_count(bit flags [NQ]);
    int n = 0;
    for (int q = 0; q < num_queues; q++) n += flags[q];
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic and handshakes
  // ---------------------------------------------------------------------------
  // Unicast and multicast of every legal length to every port, on both lanes
  // or one, with the sources' priorities free of their classes so that lossy
  // and lossless traffic share queues.
  task small_traffic();
    int lengths [4] = '{1, 4, 12, MAX_LEN};
    ick_traffic t = new();
    case ($urandom_range(2))
      0:       t.mode = T_SATURATE;
      1:       t.mode = T_BERNOULLI;
      default: t.mode = T_ONOFF;
    endcase
    t.load            = 0.3 + 0.7 * ick_traffic::urand();
    t.burst_cells     = $urandom_range(100, 10);
    t.len_max         = lengths[$urandom_range(3)];
    t.mcast_prob      = 0.6 * ick_traffic::urand();
    t.mcast_max       = ($urandom_range(2) == 0) ? num_ports : $urandom_range(num_ports, 2);
    t.dst_mask        = ($urandom_range(3) == 0) ? 16'($urandom_range(all_ports(), 1)) : all_ports();
    t.hot_ports       = ($urandom_range(3) == 0) ? $urandom_range(4, 1) : 0;
    t.prio_is_class   = $urandom_range(1);
    t.same_queue_prob = 0.3 * ick_traffic::urand();
    t.lane_mode       = ($urandom_range(3) == 0) ? $urandom_range(3, 1) : 0;
    env.traffic = t;
    env.pause_delay = $urandom_range(100, 8);
    for (int i = 0; i < 2; i++) begin
      env.grant_ready_prob[i] = ($urandom_range(3) == 0) ? 1.0 : 0.3 + 0.7 * ick_traffic::urand();
      env.gap_prob[i]         = 0.3 * ick_traffic::urand();
    end
    foreach (env.mac_period[p]) env.mac_period[p] = $urandom_range(8, 1);
    $display("[small] cycle %0d: mode %0d load %0.2f lengths 1 to %0d, multicast %0.2f of 2 to %0d ports, destinations %04h, pause response %0d",
             model.cycle, t.mode, t.load, t.len_max, t.mcast_prob, t.mcast_max, t.dst_mask, env.pause_delay);
  endtask

  // Credits of random ports held for random spans, so queues fill and drain
  task small_run(int cycles);
    for (int n = 0; n < cycles; n += SMALL_HOLD_STEP) begin
      env.credit_hold = ($urandom_range(2) == 0) ? 16'h0000 : 16'($urandom) & 16'($urandom);
      env.cycles(SMALL_HOLD_STEP);
    end
    env.credit_hold = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  // The copies left behind by a drain that did not finish
  function void small_stuck();
    for (int q = 0; q < num_queues; q++) begin
      ick_pkt head;
      int     p = q / num_classes;
      if (model.queue[q].size() == 0) continue;
      head = model.queue[q][0];
      $display("[small] queue %0d holds %0d packets, head %s lane %0d accepted %0d last grant %0d admitted %04h, port %0d busy %0d credits %0d",
               q, model.queue[q].size(), head.show(), head.lane, head.accept_cycle, head.done_cycle, head.admit,
               p, model.port_busy[p], model.credit[p]);
    end
  endfunction

  function void small_summary(string label);
    longint by_cause [8];
    foreach (by_cause[c]) by_cause[c] = 0;
    for (int q = 0; q < num_queues; q++) for (int c = 1; c < 8; c++) by_cause[c] += drops(q, c);
    $display("[small] %s: cycle %0d, %0d decisions, %0d cells dequeued, drops by cause BUFFER %0d DESC %0d INGRESS %0d HEADROOM %0d QUEUE %0d SHARED %0d, %0d lossless packets dropped, %0d XON crossings",
             label, model.cycle, model.decisions, model.dequeued_cells, by_cause[C_BUFFER], by_cause[C_DESC],
             by_cause[C_INGRESS], by_cause[C_HEADROOM], by_cause[C_QUEUE], by_cause[C_SHARED],
             model.lossless_drops, model.xon_events);
  endfunction

  // Cycles from the first with rst_n high to the first with init_done high,
  // printed after every core reset
  task small_init_watch();
    int cycles = 0;
    bit timing = 0;
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.rst_n !== 1'b1) begin
        cycles = 0;
        timing = 1;
      end else if (timing && env.vif.init_done === 1'b1) begin
        $display("[small] initialization ended %0d cycles after rst_n rose, bound %0d", cycles,
                 env.sizes.init_bound);
        timing = 0;
      end else if (timing)
        cycles++;
    end
  endtask

  task small_start(bit held = 0);
    fork
      small_init_watch();
    join_none
    if (held)
      start_held();
    else
      env.start();
  endtask

  task small_read_back();
    int singles [] = '{R_FREE_CELLS, R_BUFFER_USED, R_SHARED_USED, R_HEADROOM_USED, R_DESC_USED,
                       R_BUFFER_WM, R_SHARED_WM, R_HEADROOM_WM, R_DESC_WM, R_ERROR};
    foreach (singles[i]) apb.read_check(singles[i]);
    for (int q = 0; q < num_queues; q++) begin
      read_drop_counts(q);
      apb.read_check(R_QUEUE_WM + 4 * q);
    end
    for (int g = 0; g < num_groups; g++) apb.read_check(R_GROUP_WM + 4 * g);
  endtask

  // ---------------------------------------------------------------------------
  // Stress
  // ---------------------------------------------------------------------------
  // Rounds of random configuration and traffic. Every second round ends in a
  // drain, which needs every admitted copy sent and every pointer back. With
  // core_reset set, one round runs saturating traffic, holds about half the
  // ports so that queues hold cells beside dequeues, grants and decisions in
  // flight, and takes a core reset there.
  task small_stress(bit core_reset);
    int reset_round = core_reset ? $urandom_range(SMALL_ROUNDS - 2, 1) : -1;
    int reset_copies = 0;
    $display("[small] %0d cells, %0d descriptors per pool, %0d usable", env.sizes.num_cells,
             env.sizes.desc_per_pool, env.sizes.usable_descs);
    small_start();
    small_config(1, 1);

    for (int round = 0; round < SMALL_ROUNDS; round++) begin
      int length = $urandom_range(SMALL_ROUND_MAX, SMALL_ROUND_MIN);
      if (round > 0) small_config(0, model.idle());
      small_traffic();

      if (round == reset_round) begin
        int head_cycles = $urandom_range(length / 2, SMALL_HOLD_STEP);
        env.traffic.mode = T_SATURATE;
        small_run(head_cycles);
        env.credit_hold = 16'($urandom) | 16'($urandom);
        env.cycles(SMALL_HOLD_STEP);
        reset_copies = model.copies_waiting();
        $display("[small] cycle %0d: core reset with %0d packet copies queued", model.cycle, reset_copies);
        env.core_reset($urandom_range(12, 4));

        // No port picks while the levels are written again
        env.credit_hold = 16'hFFFF;
        env.wait_init();
        small_config(1, 1);
        small_run(length - head_cycles);
      end else
        small_run(length);

      if (round % 2 == 1 || round == SMALL_ROUNDS - 1) begin
        env.drain();
        if (!model.idle()) small_stuck();
      end
      small_summary($sformatf("round %0d", round));
    end

    small_read_back();
    check(model.decisions > 0 && model.dequeued_cells > 0, "no traffic passed");
    if (core_reset) check(reset_copies > 0, "the core reset found no packet copy queued");
    finish(0);
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  // One-cell unicast packets of one class to every port on both lanes in
  // every cycle, so descriptors are freed and taken again at the highest
  // rate. Half the ports are held first, until the descriptors or the cells
  // run out (one packet holds one of each), then every port is released, and
  // a drain ends the test.
  task small_unicast_flood();
    int full = (env.sizes.usable_descs < env.sizes.num_cells) ? env.sizes.usable_descs : env.sizes.num_cells;
    small_start();
    env.traffic.mode       = T_SATURATE;
    env.traffic.class_mask = 8'h01;
    env.credit_hold        = all_ports() >> (num_ports / 2);
    env.cycles(env.sizes.usable_descs + 500);
    small_summary($sformatf("ports 0 to %0d held", num_ports / 2 - 1));
    env.credit_hold = 0;
    env.cycles(1000);
    small_summary("every port free");
    env.drain();
    if (!model.idle()) small_stuck();
    check(model.mark_desc == full, $sformatf("at most %0d descriptors in use, expected %0d", model.mark_desc, full));
    finish(0);
  endtask

  // Every cell as a one-cell packet of queue 0 with its port held, so the
  // queue holds exactly NUM_CELLS packets when the port is released. Where
  // USABLE_DESCS is below NUM_CELLS the descriptors run out first.
  task small_full_queue();
    int expected = (env.sizes.usable_descs < env.sizes.num_cells) ? env.sizes.usable_descs : env.sizes.num_cells;
    small_start(1);
    for (int i = 0; i < env.sizes.num_cells; i++) env.send(pkt(1, 16'h0001, 0, i % num_ports, 0), i % 2);
    idle_wait();
    $display("[small] queue 0 holds %0d packets, %0d free cells", model.queue[0].size(), model.visible.free_cells);
    check(model.queue[0].size() == expected,
          $sformatf("queue 0 holds %0d packets, expected %0d", model.queue[0].size(), expected));
    apb.read_check(R_QUEUE_COUNT);
    apb.read_check(R_FREE_CELLS);
    apb.read_check(R_DESC_USED);
    env.credit_hold = 0;
    env.drain();
    apb.read_check(R_FREE_CELLS);
    finish(0);
  endtask

  // One unicast packet for every queue, sent one at a time while every port
  // is held, and the ports then released one at a time. A multicast packet to
  // every port in each class follows. Each packet comes from the ingress
  // group numbered from the other end, so that no queue and its group share
  // a number, and a numbering fault shows at the first packet, counter or
  // port it touches.
  task small_numbering();
    small_start(1);
    small_block_ends();
    for (int q = 0; q < num_queues; q++) begin
      int g = num_groups - 1 - q;
      send_wait(pkt(1 + q % 4, 16'h1 << (q / num_classes), q % num_classes, g / num_classes, g % num_classes), q % 2);
    end
    idle_wait();
    for (int q = 0; q < num_queues; q++) apb.read_check(R_QUEUE_COUNT + 4 * q);

    for (int p = 0; p < num_ports; p++) begin
      env.credit_hold &= ~(16'h1 << p);
      env.cycles(100);
      for (int c = 0; c < num_classes; c++)
        check(model.queue[queue_of(p, c)].size() == 0,
              $sformatf("queue %0d not sent once port %0d was released", queue_of(p, c), p));
    end

    for (int c = 0; c < num_classes; c++) begin
      int g = num_groups - 1 - c;
      send_wait(pkt(3, all_ports(), c, g / num_classes, g % num_classes), c % 2);
    end
    env.drain();
    for (int q = 0; q < num_queues; q++) apb.read_check(R_QUEUE_WM + 4 * q);
    for (int g = 0; g < num_groups; g++) apb.read_check(R_GROUP_WM + 4 * g);
    finish(0);
  endtask

  // The word after each per-priority, per-port, per-queue and per-group
  // block is unmapped, and a write to it must leave the block's first word
  // as it was.
  task small_block_ends();
    int ends [] = '{R_GROUP_LIMIT + 16 * num_classes, R_XON + 16 * num_classes, R_CREDIT_LIMIT + 4 * num_ports,
                    R_POLICY + 16 * num_queues, R_SCHED + 16 * num_queues, R_QUEUE_COUNT + 4 * num_queues,
                    R_QUEUE_WM + 4 * num_queues, R_GROUP_WM + 4 * num_groups, drop_addr(num_queues, C_INVALID)};
    int firsts [] = '{R_GROUP_LIMIT, R_XON, R_CREDIT_LIMIT, R_POLICY, R_SCHED, R_QUEUE_COUNT, R_QUEUE_WM,
                      R_GROUP_WM, drop_addr(0, C_INVALID)};
    bit [31:0] data;
    foreach (ends[i]) begin
      apb.read(ends[i], data);
      apb.write(ends[i], 32'h11);
      apb.read_check(firsts[i]);
    end
  endtask

  // Every queue at a quantum of 2 cells, so a 6-cell packet leaves its
  // deficit below zero and the port's pointer moves on to the next class,
  // which with one class is the same class again. Two unicast packets per
  // queue, then a multicast packet to every port in each class, are sent one
  // at a time, and each copy must leave on its own port and class.
  task small_deficit();
    small_start();
    for (int q = 0; q < num_queues; q++) apb.write(R_SCHED + 16 * q, 2 << 8);
    for (int q = 0; q < num_queues; q++) begin
      int p = q / num_classes;
      int c = q % num_classes;
      send_wait(pkt(6, 16'h1 << p, c, p, c), 0);
      send_wait(pkt(3, 16'h1 << p, c, p, c), 1);
    end
    for (int c = 0; c < num_classes; c++) send_wait(pkt(3, all_ports(), c, 0, c), c % 2);

    // A stuck port fails the bound checker in every cycle, so the drain is
    // kept short to keep the log small.
    env.drain(5000);
    finish(0);
  endtask
