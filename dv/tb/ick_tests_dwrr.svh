// =============================================================================
// ick_tests_dwrr.svh : dynamic thresholds beside deficit round robin
// =============================================================================

  // ---------------------------------------------------------------------------
  // Thresholds and scheduler weights together
  // ---------------------------------------------------------------------------
  // Classes 0 to 2 of port 0 share level 1 and are offered far more than the
  // port sends. Classes 0 and 1 have one alpha and different quanta, class 2
  // a larger alpha and the smallest quantum.
  localparam int DT_DWRR_CLASSES = 3;
  localparam int DT_DWRR_SHARED  = 640;
  localparam int DT_DWRR_LEN     = 4;
  localparam int DT_DWRR_PERIOD  = 8;
  localparam int DT_DWRR_FILL    = 600;
  localparam int DT_DWRR_SETTLE  = 1500;
  localparam int DT_DWRR_CELLS   = 1500;

  // A packet of n cells is admitted only while Q + n <= alpha (M - SH), and
  // its own charge lowers the threshold by alpha n, so a queue can stand
  // alpha L above its threshold right after an admission (L the longest
  // packet). It sits at most one packet below it while arrivals outrun the
  // port. The mean occupancy is held to 2 cells of the settled value.
  // Queues filled while the port was held can stand above the threshold that
  // the later arrivals set, and only leave it by draining, so the checks start
  // after the settling time.
  task dt_dwrr();
    int     quanta [NC] = '{48, 24, 12, 64, 64, 64, 64, 64};
    int     codes  [DT_DWRR_CLASSES] = '{2, 2, 3};
    real    alpha  [DT_DWRR_CLASSES];
    real    alpha_sum = 0.0;
    real    settled [DT_DWRR_CLASSES];
    real    sum_queue [DT_DWRR_CLASSES];
    real    sum_over [DT_DWRR_CLASSES];
    real    worst_over [DT_DWRR_CLASSES];
    longint over_cycles [DT_DWRR_CLASSES];
    bit     drained     [DT_DWRR_CLASSES];
    longint checked     [DT_DWRR_CLASSES];
    longint admitted_cells [DT_DWRR_CLASSES];
    longint admitted_pkts [DT_DWRR_CLASSES];
    longint dropped_pkts [DT_DWRR_CLASSES];
    longint dropped_prior [DT_DWRR_CLASSES];
    longint cells [NC];
    longint expected [NC];
    longint samples = 0;
    longint released;
    longint stopped;
    longint total = 0;
    bit     done  = 0;

    // Configuration
    start_held();
    model.record = 1;
    shared_size(DT_DWRR_SHARED);
    for (int c = 0; c < DT_DWRR_CLASSES; c++) begin
      policy(c, P_DYNAMIC, codes[c]);
      apb.write(R_SCHED + 16 * c, 1 | (quanta[c] << 8));
      alpha[c]   = 2.0 ** (codes[c] - 2);
      alpha_sum += alpha[c];
    end
    env.commit();
    for (int c = 0; c < DT_DWRR_CLASSES; c++) begin
      settled[c]     = alpha[c] * DT_DWRR_SHARED / (1.0 + alpha_sum);
      sum_queue[c]   = 0.0;
      sum_over[c]    = 0.0;
      worst_over[c]  = -1.0e9;
      over_cycles[c] = 0;
      drained[c]     = 0;
      checked[c]     = 0;
    end

    // Fill to the thresholds with the port held
    env.traffic = new();
    env.traffic.mode    = T_SATURATE;
    env.traffic.targets = '{0, 1, 2};
    env.traffic.len_max = DT_DWRR_LEN;
    env.cycles(DT_DWRR_FILL);

    // Paced drain with the sources still saturating
    foreach (cells[c]) cells[c] = 0;
    for (int c = 0; c < DT_DWRR_CLASSES; c++) dropped_prior[c] = drops(c, C_QUEUE) + drops(c, C_SHARED);
    env.mac_period[0]  = DT_DWRR_PERIOD;
    env.credit_hold[0] = 0;
    released = model.cycle;
    while (!done) begin
      env.cycles(1);
      for (int i = 0; i < 2; i++)
        if (env.vif.deq_valid[i] && env.vif.deq_port[i] == 0) begin
          cells[env.vif.deq_class[i]]++;
          total++;
          if (env.vif.deq_eop[i] && total >= DT_DWRR_CELLS) done = 1;
        end
      for (int c = 0; c < DT_DWRR_CLASSES; c++) begin
        int  occupancy = model.visible.q[c];
        real limit     = alpha[c] * (DT_DWRR_SHARED - model.visible.sh);
        if (model.cycle - released < DT_DWRR_SETTLE) continue;

        // Cells admitted while the port was held stay above the lower
        // threshold of later arrivals, so each queue is checked from the
        // first cycle it has drained to its threshold.
        if (!drained[c]) begin
          if (occupancy > limit) continue;
          drained[c] = 1;
        end
        if (occupancy > limit + alpha[c] * DT_DWRR_LEN) begin
          if (over_cycles[c] == 0)
            check(0, $sformatf("cycle %0d class %0d occupancy %0d above threshold %0.2f by more than one packet",
                               model.cycle, c, occupancy, limit));
          over_cycles[c]++;
        end
        sum_queue[c] += occupancy;
        sum_over[c]  += occupancy - limit;
        checked[c]++;
        if (occupancy - limit > worst_over[c]) worst_over[c] = occupancy - limit;
      end
      if (model.cycle - released >= DT_DWRR_SETTLE) samples++;
    end
    stopped = model.cycle;
    env.traffic.mode = T_OFF;
    check(samples > 0, "no cycle after the settling time");

    // Occupancy against the threshold
    for (int c = 0; c < DT_DWRR_CLASSES && samples > 0; c++) begin
      real mean_queue = (checked[c] > 0) ? sum_queue[c] / checked[c] : 0.0;
      real mean_over  = (checked[c] > 0) ? sum_over[c] / checked[c] : 0.0;
      check(checked[c] > 0, $sformatf("class %0d never drained to its threshold", c));
      $display("[dt_dwrr] class %0d alpha %0.2f: mean occupancy %0.2f, settled value %0.2f, mean excess over the threshold %0.2f, worst %0.2f",
               c, alpha[c], mean_queue, settled[c], mean_over, worst_over[c]);
      check(mean_queue >= settled[c] - 2.0 && mean_queue <= settled[c] + 2.0,
            $sformatf("class %0d mean occupancy %0.2f, expected %0.2f within 2 cells", c, mean_queue, settled[c]));
      check(mean_over >= -DT_DWRR_LEN && mean_over <= alpha[c] * DT_DWRR_LEN,
            $sformatf("class %0d mean excess over the threshold %0.2f, expected %0d to %0.2f", c, mean_over,
                      -DT_DWRR_LEN, alpha[c] * DT_DWRR_LEN));
    end

    // Dequeue share against deficit round robin
    foreach (dwrr_lens[c]) dwrr_lens[c].delete();
    for (int c = 0; c < DT_DWRR_CLASSES; c++) begin
      admitted_cells[c] = 0;
      admitted_pkts[c]  = 0;
    end
    foreach (model.history[i]) begin
      ick_pkt packet = model.history[i];
      if (!packet.admit[0] || packet.cls >= DT_DWRR_CLASSES) continue;
      dwrr_lens[packet.cls].push_back(packet.len);
      if (packet.accept_cycle >= released && packet.accept_cycle < stopped) begin
        admitted_cells[packet.cls] += packet.len;
        admitted_pkts[packet.cls]++;
      end
    end
    dwrr_expect(quanta, total, expected);
    for (int c = 0; c < DT_DWRR_CLASSES; c++) begin
      $display("[dt_dwrr] class %0d quantum %0d: %0d cells sent, %0d expected", c, quanta[c], cells[c],
               expected[c]);
      check(cells[c] == expected[c],
            $sformatf("class %0d sent %0d cells, expected %0d", c, cells[c], expected[c]));
    end

    // Admissions follow the drain
    for (int c = 0; c < DT_DWRR_CLASSES; c++) begin
      dropped_pkts[c] = drops(c, C_QUEUE) + drops(c, C_SHARED) - dropped_prior[c];
      $display("[dt_dwrr] class %0d: %0d packets of %0d cells admitted, %0d dropped while the port sent",
               c, admitted_pkts[c], admitted_cells[c], dropped_pkts[c]);
      check(dropped_pkts[c] > admitted_pkts[c], $sformatf("class %0d was not overloaded", c));
    end
    check(admitted_cells[0] > admitted_cells[1],
          "class 0 admitted no more than class 1 at the same threshold and a larger quantum");

    env.mac_period[0] = 1;
    env.drain();
    for (int c = 0; c < DT_DWRR_CLASSES; c++) read_drop_counts(c);
    model.record = 0;
    finish(0);
  endtask
