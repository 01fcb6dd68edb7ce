// =============================================================================
// ick_tests_quantum.svh : scheduler queues at a quantum of 0
// =============================================================================

  // ---------------------------------------------------------------------------
  // Run lengths
  // ---------------------------------------------------------------------------
  localparam int ZERO_SETTLE_CYCLES = 100;
  localparam int ZERO_RUN_CYCLES    = 3000;
  localparam int ZERO_DRAIN_CYCLES  = 5000;

  // ---------------------------------------------------------------------------
  // Quantum of 0 beside other levels and quanta
  // ---------------------------------------------------------------------------
  // Backlogs are built with every credit held and then released together, so
  // every queue is ready at the first pick and the model's pick order holds
  // from the reset state of the scheduler. Ports 0, 6 and 15 hold a quantum-0
  // queue at level 0 over a level 1 queue at quantum 64. Ports 3 and 11 hold
  // only a quantum-0 queue, and the 36-cell packet on port 11 takes its
  // deficit to the lowest value section 10.2 allows. Ports 9 and 12 share a
  // level between quantum-0 queues and one with a quantum of a few cells.
  // A stuck port leaves its cells queued, so the drain is kept short.
  task sched_zero_quantum();
    int     over_ports [3] = '{0, 6, 15};
    int     alone_lens [6] = '{1, 36, 2, 3, 1, 2};
    int     mixed_lens [3] = '{1, 2, 3};
    int     mixed_classes [3] = '{2, 6, 7};
    int     queued [NP];
    int     expected [NP];
    int     sent [NP];
    int     cell_idx [NP];
    int     mismatches [NP];
    ick_pkt order [NP][$];

    start_held();
    foreach (queued[p]) begin
      queued[p]     = 0;
      expected[p]   = 0;
      sent[p]       = 0;
      cell_idx[p]   = 0;
      mismatches[p] = 0;
    end

    // Level 0 at quantum 0 over level 1 at quantum 64
    foreach (over_ports[i]) begin
      int p = over_ports[i];
      apb.write(R_SCHED + 16 * queue_of(p, 0), 'h0000);
      apb.write(R_SCHED + 16 * queue_of(p, 1), 'h4001);
      for (int k = 0; k < 6; k++) env.send(pkt(2, 16'h1 << p, k % 2, p), k % 2);
      queued[p] += 6;
    end

    // Quantum 0 alone on its port
    apb.write(R_SCHED + 16 * queue_of(3, 0), 'h0000);
    for (int k = 0; k < 6; k++) env.send(pkt(2, 16'h1 << 3, 0, 3), k % 2);
    queued[3] += 6;
    apb.write(R_SCHED + 16 * queue_of(11, 5), 'h0003);
    foreach (alone_lens[k]) env.send(pkt(alone_lens[k], 16'h1 << 11, 5, 11), k % 2);
    queued[11] += 6;

    // Quantum 0 beside a small quantum at one level
    apb.write(R_SCHED + 16 * queue_of(9, 0), 'h0002);
    apb.write(R_SCHED + 16 * queue_of(9, 1), 'h0402);
    for (int k = 0; k < 16; k++) env.send(pkt(2, 16'h1 << 9, k % 2, 9), k % 2);
    queued[9] += 16;
    apb.write(R_SCHED + 16 * queue_of(12, 2), 'h0301);
    apb.write(R_SCHED + 16 * queue_of(12, 6), 'h0001);
    apb.write(R_SCHED + 16 * queue_of(12, 7), 'h0001);
    for (int k = 0; k < 18; k++)
      env.send(pkt(mixed_lens[(k / 3) % 3], 16'h1 << 12, mixed_classes[k % 3], 12), k % 2);
    queued[12] += 18;

    idle_wait();
    env.cycles(ZERO_SETTLE_CYCLES);

    // Expected departures
    for (int p = 0; p < NP; p++) begin
      string classes = "";
      model.port_order(p, order[p]);
      for (int i = 0; i < order[p].size(); i++) begin
        expected[p] += order[p][i].len;
        classes = {classes, $sformatf(" %0d", order[p][i].cls)};
      end
      check(order[p].size() == queued[p],
            $sformatf("port %0d holds %0d packets, %0d were sent to it", p, order[p].size(), queued[p]));
      if (order[p].size() > 0)
        $display("[sched_zero_quantum] port %0d: %0d cells expected, classes in order%s", p, expected[p],
                 classes);
    end

    // Every cell in the model's order
    env.credit_hold = 0;
    repeat (ZERO_RUN_CYCLES) begin
      env.cycles(1);
      for (int i = 0; i < 2; i++)
        if (env.vif.deq_valid[i]) begin
          int     p   = env.vif.deq_port[i];
          int     idx = cell_idx[p];
          ick_pkt packet;
          sent[p]++;
          if (order[p].size() == 0) begin
            if (mismatches[p]++ == 0)
              check(0, $sformatf("port %0d sent class %0d pointer %0d after its last expected cell", p,
                                 env.vif.deq_class[i], env.vif.deq_cell[i]));
            continue;
          end
          packet = order[p][0];
          if (env.vif.deq_class[i] != packet.cls || env.vif.deq_cell[i] != packet.cells[idx] ||
              env.vif.deq_sop[i] != (idx == 0) || env.vif.deq_eop[i] != (idx == packet.len - 1)) begin
            if (mismatches[p]++ == 0)
              check(0, $sformatf("port %0d cell %0d sent class %0d pointer %0d sop %0d eop %0d, expected cell %0d of %s at pointer %0d",
                                 p, sent[p] - 1, env.vif.deq_class[i], env.vif.deq_cell[i], env.vif.deq_sop[i],
                                 env.vif.deq_eop[i], idx, packet.show(), packet.cells[idx]));
          end
          cell_idx[p]++;
          if (cell_idx[p] == packet.len) begin
            void'(order[p].pop_front());
            cell_idx[p] = 0;
          end
        end
    end

    for (int p = 0; p < NP; p++) begin
      if (expected[p] == 0 && sent[p] == 0) continue;
      $display("[sched_zero_quantum] port %0d: %0d of %0d cells sent in %0d cycles, %0d out of order", p, sent[p],
               expected[p], ZERO_RUN_CYCLES, mismatches[p]);
      check(sent[p] == expected[p],
            $sformatf("port %0d sent %0d of its %0d cells in %0d cycles", p, sent[p], expected[p], ZERO_RUN_CYCLES));
    end

    env.drain(ZERO_DRAIN_CYCLES);
    finish(0);
  endtask
