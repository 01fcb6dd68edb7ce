// =============================================================================
// ick_tests_progress.svh : dequeue bound at two ports and one class
// =============================================================================

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int  PROGRESS_BOUND  = 30;
  localparam int  PROGRESS_CYCLES = 6000;
  localparam real PROGRESS_LOAD   = 0.2;

  // ---------------------------------------------------------------------------
  // Wait measure
  // ---------------------------------------------------------------------------
  // Taken from the reference model. A port waits while it is inside a packet
  // or its oldest packet is whole, any dequeue of the port ends the wait, and
  // only cycles that start with a credit in the model's counter are counted.
  // With one class per port, the refills ahead of each packet follow from
  // the packets the port has started.
  int     progress_longest  [2];
  int     progress_refilled [2];
  int     progress_packets  [2];
  int     progress_quantum  [2];

  task progress_watch();
    int     wait_cycles [2];
    int     deficit     [2];
    bit     waiting     [2];
    bit     counted     [2];
    longint sent_before [2];
    ick_pkt started     [2];

    for (int p = 0; p < 2; p++) begin
      wait_cycles[p]       = 0;
      deficit[p]           = 0;
      waiting[p]           = 0;
      counted[p]           = 0;
      sent_before[p]       = model.port_cells[p];
      started[p]           = null;
      progress_longest[p]  = 0;
      progress_refilled[p] = 0;
      progress_packets[p]  = 0;
    end

    // The model has taken the cycle's sample by the falling edge
    forever begin
      @(negedge env.vif.clk);
      for (int p = 0; p < 2; p++) begin
        int q = queue_of(p, 0);

        if (model.port_cells[p] != sent_before[p] || !waiting[p]) wait_cycles[p] = 0;
        else if (counted[p]) wait_cycles[p]++;
        if (wait_cycles[p] > progress_longest[p]) progress_longest[p] = wait_cycles[p];
        sent_before[p] = model.port_cells[p];

        // Refills before each new packet of the port
        if (model.port_pkt[p] != null && model.port_pkt[p] != started[p]) begin
          int refills = 0;
          started[p] = model.port_pkt[p];
          while (deficit[p] <= 0) begin
            deficit[p] += progress_quantum[p];
            refills++;
          end
          deficit[p] -= started[p].len;
          progress_packets[p]++;
          if (refills > 1) progress_refilled[p]++;
        end

        waiting[p] = model.port_busy[p] ||
                     (model.queue[q].size() > 0 && model.queue[q][0].complete);
        counted[p] = model.credit[p] >= 1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Common steps
  // ---------------------------------------------------------------------------
  function bit progress_test(string name);
    return name inside {"progress_clipped_credit", "progress_low_quantum", "progress_full_quantum"};
  endfunction

  task progress_run(string name);
    if (num_ports != 2 || num_classes != 1)
      $fatal(1, "test %s runs only with 2 ports and 1 class", name);
    case (name)
      "progress_clipped_credit": progress_clipped_credit();
      "progress_low_quantum":    progress_quantum_load(1, 2);
      "progress_full_quantum":   progress_quantum_load(MAX_LEN, 255);
      default:                   $fatal(1, "unknown test %s", name);
    endcase
  endtask

  task progress_start(bit held);
    foreach (progress_quantum[p]) progress_quantum[p] = 64;
    small_start(held);
    fork
      progress_watch();
    join_none
  endtask

  task progress_report();
    for (int p = 0; p < 2; p++)
      $display("[progress] port %0d quantum %0d: %0d packets, %0d after more than one refill, longest wait %0d cycles",
               p, progress_quantum[p], progress_packets[p], progress_refilled[p], progress_longest[p]);
  endtask

  // ---------------------------------------------------------------------------
  // Clipped credit
  // ---------------------------------------------------------------------------
  // Port 0 at a credit limit of 0 gets one credit, which its counter clips
  // and flags as an overflow. Five one-cell packets then wait for it with no
  // credit in the counter, so the port sends nothing and its wait is not
  // counted. Port 1 keeps its credits and sends its own packets meanwhile.
  task progress_clipped_credit();
    int port = 0;
    int other = 1;
    int queue = queue_of(port, 0);

    progress_start(1);
    env.credit_hold = 16'h1 << port;
    apb.write(R_CREDIT_LIMIT + 4 * port, 0);
    env.extra_credit[port] = 1;
    env.cycles(8);
    check(model.credit_flag[port] && model.credit[port] == 0,
          $sformatf("port %0d credit %0d overflow %0d after a credit at a limit of 0", port,
                    model.credit[port], model.credit_flag[port]));
    apb.read_check(R_CREDIT_OVERFLOW);

    for (int i = 0; i < 5; i++) begin
      env.send(pkt(1, 16'h1 << port, 0, i % 2, 0), i % 2);
      env.send(pkt(1, 16'h1 << other, 0, i % 2, 0), 1 - i % 2);
    end
    idle_wait();
    env.cycles(10 * PROGRESS_BOUND);
    check(model.queue[queue].size() == 5 && model.port_cells[port] == 0,
          $sformatf("port %0d holds %0d packets and sent %0d cells, expected 5 and 0", port,
                    model.queue[queue].size(), model.port_cells[port]));
    check(progress_longest[port] == 0,
          $sformatf("port %0d counted a wait of %0d cycles with no credit", port, progress_longest[port]));
    check(model.port_cells[other] == 5, $sformatf("port %0d sent %0d cells, expected 5", other,
                                                  model.port_cells[other]));
    progress_report();

    apb.write(R_CREDIT_LIMIT + 4 * port, 32);
    env.drain(5000);
    check(model.port_cells[port] == 5, $sformatf("port %0d sent %0d cells after its limit was raised, expected 5",
                                                 port, model.port_cells[port]));
    finish(0);
  endtask

  // ---------------------------------------------------------------------------
  // Quanta under load
  // ---------------------------------------------------------------------------
  // Longest packets to either port on both lanes, at a load of 0.2 cells per
  // lane and cycle, with each port's quantum drawn from low to high. The MAC
  // returns a credit for each freed slot.
  task progress_quantum_load(int low, int high);
    progress_start(0);
    for (int p = 0; p < 2; p++) begin
      progress_quantum[p] = $urandom_range(high, low);
      apb.write(R_SCHED + 16 * queue_of(p, 0), progress_quantum[p] << 8);
    end

    repeat (PROGRESS_CYCLES) begin
      for (int lane = 0; lane < 2; lane++)
        if (ick_traffic::urand() < PROGRESS_LOAD / MAX_LEN)
          env.send(pkt(MAX_LEN, 16'h1 << $urandom_range(1), 0, lane, 0), lane);
      env.cycles(1);
    end
    env.drain(20000);
    progress_report();

    // The case exists only where a packet waits for more than one refill
    if (low < MAX_LEN)
      check(progress_refilled[0] + progress_refilled[1] > 0, "no packet waited for more than one refill");
    else
      for (int p = 0; p < 2; p++)
        check(progress_longest[p] <= PROGRESS_BOUND,
              $sformatf("port %0d waited %0d cycles with credit, bound %0d", p, progress_longest[p],
                        PROGRESS_BOUND));
    check(progress_packets[0] > 0 && progress_packets[1] > 0, "a port sent no packet");
    finish(0);
  endtask
