// =============================================================================
// tb_queue_manager.sv : queue manager unit testbench
// =============================================================================
`include "ick_defs.vh"

module tb_queue_manager #(
    parameter NUM_PORTS     = 4,
    parameter NUM_CLASSES   = 2,
    parameter NUM_CELLS     = 256,
    parameter MAX_PKT_CELLS = 36,
    parameter DESC_PER_POOL = 128
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam L = `ICK_LANES;
  localparam NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam CLASS_W = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1;
  localparam QUEUE_W = PORT_W + CLASS_W;
  localparam GROUP_W = PORT_W + CLASS_W;
  localparam CELL_W = $clog2(NUM_CELLS);
  localparam LEN_W = $clog2(MAX_PKT_CELLS + 1);
  localparam COPY_W = $clog2(NUM_PORTS + 1);
  localparam SEQ_W = `ICK_SEQ_W;
  localparam NUM_BANKS = `ICK_BANKS;
  localparam USABLE_DESCS = 2 * DESC_PER_POOL - 4 * NUM_QUEUES;
  localparam INIT_LIMIT = NUM_CELLS / 2 + 64;
  localparam READY_AFTER_APPEND = 3;
  localparam READY_AFTER_REMOVAL = 4;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  reg                         clk;
  reg                         rst_n;
  wire                        init_done;
  reg  [               L-1:0] app_valid;
  wire [               L-1:0] app_ready;
  reg  [       L*QUEUE_W-1:0] app_queue;
  reg  [               L-1:0] app_lane;
  reg  [        L*CELL_W-1:0] app_first_cell;
  reg  [         L*LEN_W-1:0] app_length;
  reg  [        L*COPY_W-1:0] app_copies;
  reg  [               L-1:0] app_charge;
  reg  [       L*GROUP_W-1:0] app_group;
  reg  [         L*SEQ_W-1:0] app_seq;
  reg  [               L-1:0] lnk_wr_valid;
  reg  [        L*CELL_W-1:0] lnk_wr_addr;
  reg  [        L*CELL_W-1:0] lnk_wr_data;
  reg  [       NUM_BANKS-1:0] lnk_rd_en;
  reg  [NUM_BANKS*CELL_W-1:0] lnk_rd_addr;
  wire [NUM_BANKS*CELL_W-1:0] lnk_rd_data;
  wire [      NUM_QUEUES-1:0] q_ready;
  reg  [               L-1:0] rm_valid;
  reg  [       L*QUEUE_W-1:0] rm_queue;
  wire [        L*CELL_W-1:0] rm_first_cell;
  wire [         L*LEN_W-1:0] rm_length;
  wire [        L*COPY_W-1:0] rm_copies;
  wire [               L-1:0] rm_charge;
  wire [       L*GROUP_W-1:0] rm_group;

  ick_queue_manager #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .app_valid     (app_valid),
      .app_ready     (app_ready),
      .app_queue     (app_queue),
      .app_lane      (app_lane),
      .app_first_cell(app_first_cell),
      .app_length    (app_length),
      .app_copies    (app_copies),
      .app_charge    (app_charge),
      .app_group     (app_group),
      .app_seq       (app_seq),
      .lnk_wr_valid  (lnk_wr_valid),
      .lnk_wr_addr   (lnk_wr_addr),
      .lnk_wr_data   (lnk_wr_data),
      .lnk_rd_en     (lnk_rd_en),
      .lnk_rd_addr   (lnk_rd_addr),
      .lnk_rd_data   (lnk_rd_data),
      .q_ready       (q_ready),
      .rm_valid      (rm_valid),
      .rm_queue      (rm_queue),
      .rm_first_cell (rm_first_cell),
      .rm_length     (rm_length),
      .rm_copies     (rm_copies),
      .rm_charge     (rm_charge),
      .rm_group      (rm_group)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // A packet copy as the multicast unit appends it.
  typedef struct packed {
    logic [QUEUE_W-1:0] queue;
    logic               lane;
    logic [CELL_W-1:0]  first_cell;
    logic [LEN_W-1:0]   length;
    logic [COPY_W-1:0]  copies;
    logic               charge;
    logic [GROUP_W-1:0] group;
    logic [SEQ_W-1:0]   seq;
  } packet_t;

  // Decided copies waiting in the lane that completes them, in order
  packet_t lane_fifo                 [         L] [$];
  int      lane_due                  [         L] [$];

  // Appended copies per queue, keyed by sequence number
  packet_t stored                    [int];
  int      stored_cycle              [int];
  int      queue_stored              [NUM_QUEUES];
  int      arrival_seq               [NUM_QUEUES];
  int      depart_seq                [NUM_QUEUES];
  int      last_removal              [NUM_QUEUES];

  // Removals waiting for their result
  packet_t expect_rm                 [         L];
  bit      expect_rm_valid           [         L];

  int      cycle;
  int      watchdog_limit;
  int      errors;
  int      appended;
  int      removed;
  int      outstanding;
  int      cap;
  string   test_name;

  // Traffic knobs
  int      decide_pct;
  int      remove_pct;
  int      app_valid_pct;
  int      max_delay;
  int      queue_span;
  bit      random_lanes;

  // Coverage seen through the design hierarchy, never used for checking
  int      cov_same_subq_remove;
  int      cov_same_subq_read;
  int      cov_same_subq_fill;
  int      cov_same_pool_removal;
  int      cov_both_append_one_queue;
  int      cov_one_pool_ready;

  function automatic int key(input int queue, input int seq);
    return queue * 65536 + (seq % 65536);
  endfunction

  function automatic int urange(input int low, input int high);
    return low + ($urandom % (high - low + 1));
  endfunction

  task automatic fail(input string message);
    errors = errors + 1;
    $error("[%0d] %s", cycle, message);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // ---------------------------------------------------------------------------
  // Model reset
  // ---------------------------------------------------------------------------
  task automatic model_reset();
    for (int lane = 0; lane < L; lane++) begin
      lane_fifo[lane].delete();
      lane_due[lane].delete();
      expect_rm_valid[lane] = 1'b0;
    end
    stored.delete();
    stored_cycle.delete();
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      queue_stored[queue] = 0;
      arrival_seq[queue]  = 0;
      depart_seq[queue]   = 0;
      last_removal[queue] = -100;
    end
    outstanding = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Decisions: a new copy takes its queue's next arrival number
  // ---------------------------------------------------------------------------
  task automatic decide(input int queue, input int lane, input int delay);
    packet_t packet;
    int due;
    packet.queue       = queue[QUEUE_W-1:0];
    packet.lane        = lane[0];
    packet.first_cell  = $urandom;
    packet.length      = $urandom;
    packet.copies      = $urandom;
    packet.charge      = $urandom;
    packet.group       = $urandom;
    packet.seq         = arrival_seq[queue][SEQ_W-1:0];
    arrival_seq[queue] = arrival_seq[queue] + 1;
    due                = cycle + delay;
    if (lane_due[lane].size() != 0 && lane_due[lane][$] > due) due = lane_due[lane][$];
    lane_fifo[lane].push_back(packet);
    lane_due[lane].push_back(due);
    outstanding = outstanding + 1;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus drivers, called at the falling edge
  // ---------------------------------------------------------------------------
  task automatic idle_inputs();
    app_valid    = '0;
    rm_valid     = '0;
    lnk_wr_valid = '0;
    lnk_rd_en    = '0;
  endtask

  // The oldest completed copies go out, port 0 before port 1 within a lane.
  task automatic drive_appends();
    packet_t choice     [L];
    int      choice_lane[L];
    int      taken      [L];
    int      count;
    int      first_lane;
    app_valid = '0;
    count = 0;
    taken[0] = 0;
    taken[1] = 0;
    first_lane = random_lanes ? urange(0, 1) : 0;
    for (int pick = 0; pick < L; pick++) begin
      for (int step = 0; step < L; step++) begin
        int lane;
        lane = (first_lane + step + pick) % L;
        if (count == pick && lane_fifo[lane].size() > taken[lane] &&
            lane_due[lane][taken[lane]] <= cycle) begin
          choice[pick] = lane_fifo[lane][taken[lane]];
          choice_lane[pick] = lane;
          taken[lane] = taken[lane] + 1;
          count = count + 1;
        end
      end
    end
    for (int port = 0; port < count; port++) begin
      if (urange(1, 100) <= app_valid_pct) begin
        app_valid[port] = 1'b1;
        app_queue[port*QUEUE_W+:QUEUE_W] = choice[port].queue;
        app_lane[port] = choice[port].lane;
        app_first_cell[port*CELL_W+:CELL_W] = choice[port].first_cell;
        app_length[port*LEN_W+:LEN_W] = choice[port].length;
        app_copies[port*COPY_W+:COPY_W] = choice[port].copies;
        app_charge[port] = choice[port].charge;
        app_group[port*GROUP_W+:GROUP_W] = choice[port].group;
        app_seq[port*SEQ_W+:SEQ_W] = choice[port].seq;
      end else begin
        break;
      end
    end
    if (app_ready == 2'b01) cov_one_pool_ready = cov_one_pool_ready + 1;

    // Handshakes of this cycle, ready never depending on valid
    for (int port = 0; port < L; port++) begin
      if (app_valid[port] && app_ready[port]) begin
        packet_t packet;
        int k;
        packet = lane_fifo[choice_lane[port]].pop_front();
        void'(lane_due[choice_lane[port]].pop_front());
        if (packet != choice[port]) fail("testbench lane order broken");
        k = key(packet.queue, packet.seq);
        stored[k] = packet;
        stored_cycle[k] = cycle;
        queue_stored[packet.queue] = queue_stored[packet.queue] + 1;
        appended = appended + 1;
      end
    end
    if ((&(app_valid & app_ready)) && (app_queue[0+:QUEUE_W] == app_queue[QUEUE_W+:QUEUE_W]))
      cov_both_append_one_queue = cov_both_append_one_queue + 1;
  endtask

  // Removal choices follow q_ready only, as the egress scheduler does.
  task automatic drive_removals(input int pct);
    int start;
    int count;
    rm_valid = '0;
    count = 0;
    start = urange(0, NUM_QUEUES - 1);
    for (int step = 0; step < NUM_QUEUES && count < L; step++) begin
      int queue;
      queue = (start + step) % NUM_QUEUES;
      if (q_ready[queue] && urange(1, 100) <= pct) begin
        int k;
        k = key(queue, depart_seq[queue]);
        if (!stored.exists(k)) begin
          fail($sformatf("q_ready[%0d] high but sequence %0d not appended", queue, depart_seq[queue]
               ));
        end else begin
          rm_valid[count] = 1'b1;
          rm_queue[count*QUEUE_W+:QUEUE_W] = queue[QUEUE_W-1:0];
          expect_rm[count] = stored[k];
          expect_rm_valid[count] = 1'b1;
          stored.delete(k);
          stored_cycle.delete(k);
          queue_stored[queue] = queue_stored[queue] - 1;
          depart_seq[queue] = depart_seq[queue] + 1;
          last_removal[queue] = cycle;
          outstanding = outstanding - 1;
          removed = removed + 1;
          count = count + 1;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks, called at the falling edge before new stimulus
  // ---------------------------------------------------------------------------
  task automatic check_removals();
    for (int port = 0; port < L; port++) begin
      if (expect_rm_valid[port]) begin
        packet_t want;
        want = expect_rm[port];
        if (rm_first_cell[port*CELL_W+:CELL_W] !== want.first_cell ||
            rm_length[port*LEN_W+:LEN_W] !== want.length ||
            rm_copies[port*COPY_W+:COPY_W] !== want.copies ||
            rm_charge[port] !== want.charge ||
            rm_group[port*GROUP_W+:GROUP_W] !== want.group)
          fail($sformatf(
               "removal port %0d queue %0d seq %0d: want cell %0h len %0d copies %0d charge %0d group %0d, saw cell %0h len %0d copies %0d charge %0d group %0d",
               port,
               want.queue,
               want.seq,
               want.first_cell,
               want.length,
               want.copies,
               want.charge,
               want.group,
               rm_first_cell[port*CELL_W+:CELL_W],
               rm_length[port*LEN_W+:LEN_W],
               rm_copies[port*COPY_W+:COPY_W],
               rm_charge[port],
               rm_group[port*GROUP_W+:GROUP_W]
               ));
        expect_rm_valid[port] = 1'b0;
      end
    end
  endtask

  // A queue is ready exactly when its next copy is held, allowing the
  // design's fixed pipeline delays after an append or a removal.
  task automatic check_ready();
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      int k;
      k = key(queue, depart_seq[queue]);
      if (q_ready[queue] && last_removal[queue] == cycle - 1)
        fail($sformatf("q_ready[%0d] high in the cycle after its removal", queue));
      if (q_ready[queue] && !stored.exists(k))
        fail($sformatf("q_ready[%0d] high, next sequence %0d not appended", queue, depart_seq[queue]
             ));
      if (!q_ready[queue] && stored.exists(
              k
          ) && stored_cycle[k] <= cycle - READY_AFTER_APPEND &&
              last_removal[queue] <= cycle - READY_AFTER_REMOVAL)
        fail($sformatf(
             "q_ready[%0d] low, sequence %0d appended in cycle %0d",
             queue,
             depart_seq[queue],
             stored_cycle[k]
             ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Coverage taps
  // ---------------------------------------------------------------------------
  // Same sub-queue meetings of an append (one register after its handshake)
  // with a removal that empties it: in the removal cycle, during the refill
  // read and when the refill returns.
  localparam SUBQ_W = QUEUE_W + 2;
  localparam DESC_W = $clog2(DESC_PER_POOL);

  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < L; port++) begin
        for (int lane = 0; lane < L; lane++) begin
          if (dut.append_valid_reg[port]) begin
            if (rm_valid[lane] &&
                dut.append_subq_reg[port*SUBQ_W+:SUBQ_W] ==
                {rm_queue[lane*QUEUE_W+:QUEUE_W], dut.rm_select[lane*2+:2]} &&
                dut.rm_entry[lane*dut.ENTRY_W+:DESC_W] == dut.app_tail[port*DESC_W+:DESC_W])
              cov_same_subq_remove = cov_same_subq_remove + 1;
            if (dut.removal_valid_reg[lane] &&
                dut.append_subq_reg[port*SUBQ_W+:SUBQ_W] ==
                dut.removal_subq_reg[lane*SUBQ_W+:SUBQ_W] &&
                dut.removal_next_reg[lane*DESC_W+:DESC_W] == dut.app_tail[port*DESC_W+:DESC_W])
              cov_same_subq_read = cov_same_subq_read + 1;
            if (dut.fill_valid_reg[lane] &&
                dut.append_subq_reg[port*SUBQ_W+:SUBQ_W] == dut.fill_subq_reg[lane*SUBQ_W+:SUBQ_W])
              cov_same_subq_fill = cov_same_subq_fill + 1;
          end
        end
      end
      if (&dut.removal_valid_reg && dut.removal_subq_reg[0] == dut.removal_subq_reg[SUBQ_W])
        cov_same_pool_removal = cov_same_pool_removal + 1;
    end
  end

  // ===========================================================================
  // Cycle helpers
  // ===========================================================================
  task automatic step();
    @(posedge clk);
    #1;
    cycle = cycle + 1;
    if (cycle > watchdog_limit) $fatal(1, "watchdog: %0d cycles", cycle);
    @(negedge clk);
  endtask

  task automatic apply_reset();
    idle_inputs();
    rst_n = 1'b0;
    repeat (5) step();
    rst_n = 1'b1;
    model_reset();
  endtask

  task automatic wait_init();
    int waited;
    waited = 0;
    while (!init_done) begin
      if (app_ready !== 2'b00) fail("app_ready high during initialization");
      if (q_ready !== '0) fail("q_ready high during initialization");
      step();
      waited = waited + 1;
      if (waited > INIT_LIMIT) $fatal(1, "init_done not high after %0d cycles", waited);
    end
    $display("[%0d] init_done after %0d cycles", cycle, waited);
  endtask

  // One cycle of traffic: check, remove, append, decide.
  task automatic traffic_cycle(input int remove_now, input int decide_now);
    check_removals();
    check_ready();
    drive_removals(remove_now);
    drive_appends();
    for (int lane = 0; lane < L; lane++) begin
      if (outstanding < cap && urange(1, 100) <= decide_now)
        decide(urange(0, queue_span - 1), lane, urange(0, max_delay));
    end
    step();
  endtask

  // Run until every decided copy has been appended and removed.
  task automatic drain();
    int guard;
    guard = 0;
    while (outstanding != 0 || expect_rm_valid[0] || expect_rm_valid[1]) begin
      traffic_cycle(100, 0);
      guard = guard + 1;
      if (guard > 20000) $fatal(1, "drain stuck with %0d copies outstanding", outstanding);
    end
    idle_inputs();
    repeat (READY_AFTER_REMOVAL) begin
      check_ready();
      step();
    end
  endtask

  task automatic set_traffic(input int decide_in, input int remove_in, input int valid_in,
                             input int delay_in);
    decide_pct    = decide_in;
    remove_pct    = remove_in;
    app_valid_pct = valid_in;
    max_delay     = delay_in;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  // Lengths 0 and 1 with an append landing on the sub-queue being removed,
  // at every offset around the removal, for both pools.
  task automatic test_short_subqueue();
    queue_span   = 1;
    random_lanes = 1'b0;
    set_traffic(0, 0, 100, 0);
    for (int depth = 0; depth < 3; depth++) begin
      for (int offset = -3; offset <= 3; offset++) begin
        for (int flip = 0; flip < 4; flip++) begin
          for (int extra = 0; extra < flip; extra++) decide(1 % NUM_QUEUES, 0, 0);
          for (int fill = 0; fill < depth; fill++) decide(0, 0, 0);
          repeat (8) traffic_cycle(0, 0);
          for (int t = -4; t <= 8; t++) begin
            if (t == offset) decide(0, 0, 0);
            traffic_cycle((t == 0) ? 100 : 0, 0);
          end
          drain();
        end
      end
    end
    if (cov_same_subq_remove == 0) fail("no append met the removal of a one-copy sub-queue");
    if (cov_same_subq_read == 0) fail("no append met the refill read of its sub-queue");
    if (cov_same_subq_fill == 0) fail("no append met the refill return of its sub-queue");
  endtask

  // Both ports append to one queue, from one lane and from both lanes.
  task automatic test_both_appends();
    queue_span   = 2;
    random_lanes = 1'b1;
    set_traffic(0, 0, 100, 0);
    for (int round = 0; round < 40; round++) begin
      int queue;
      queue = urange(0, NUM_QUEUES - 1);
      if (round % 2 == 0) begin
        decide(queue, 0, 0);
        decide(queue, 0, 0);
      end else begin
        decide(queue, 0, 0);
        decide(queue, 1, 0);
      end
      repeat (urange(0, 3)) traffic_cycle(0, 0);
      repeat (urange(0, 6)) traffic_cycle(100, 0);
    end
    drain();
    if (cov_both_append_one_queue == 0) fail("no cycle appended twice to one queue");
  endtask

  // Both removals of a cycle read one pool.
  task automatic test_removals_one_pool();
    queue_span   = NUM_QUEUES;
    random_lanes = 1'b1;
    set_traffic(0, 0, 100, 0);
    for (int round = 0; round < 20; round++) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) decide(queue, queue % 2, 0);
      repeat (NUM_QUEUES) traffic_cycle(0, 0);
      repeat (10) traffic_cycle(100, 0);
    end
    drain();
    if (cov_same_pool_removal == 0) fail("no cycle removed twice from one pool");
  endtask

  // A long copy with sequence 0 completes after sequences 1 and 2 of the
  // other lane, which went to different pools.
  task automatic test_sequence_merge();
    queue_span   = 1;
    random_lanes = 1'b0;
    set_traffic(0, 0, 100, 0);
    for (int round = 0; round < 6; round++) begin
      int queue;
      queue = round % NUM_QUEUES;
      decide(queue, 0, 30);
      decide(queue, 1, 0);
      decide(queue, 1, 0);
      for (int t = 0; t < 26; t++) begin
        traffic_cycle(100, 0);
        if (q_ready[queue]) fail("queue ready before its oldest copy was appended");
      end
      if (!stored.exists(
              key(queue, 1)
          ) || !stored.exists(
              key(queue, 2)
          ) || stored_cycle[key(
              queue, 1
          )] != stored_cycle[key(
              queue, 2
          )])
        fail("sequences 1 and 2 were not appended together");
      drain();
      if (depart_seq[queue] != arrival_seq[queue]) fail("merge did not send every copy");
    end
  endtask

  // Descriptors run out: both pools, then one pool only.
  task automatic test_exhaust();
    int accepted;
    int guard;
    int idle;
    queue_span   = NUM_QUEUES;
    random_lanes = 1'b1;
    set_traffic(0, 0, 100, 0);
    cap = USABLE_DESCS + 8;
    for (int copy = 0; copy < USABLE_DESCS + 8; copy++)
      decide(urange(0, NUM_QUEUES - 1), urange(0, 1), 0);
    guard = 0;
    idle  = 0;
    while (idle < 20) begin
      idle = (app_ready == 2'b00) ? idle + 1 : 0;
      traffic_cycle(0, 0);
      guard = guard + 1;
      if (guard > 4 * USABLE_DESCS) $fatal(1, "descriptors never ran out");
    end
    accepted = appended;
    if (accepted != USABLE_DESCS)
      fail($sformatf("took %0d descriptors, expected %0d", accepted, USABLE_DESCS));
    if (app_ready != 2'b00) fail("app_ready rose with no descriptor free");

    // Free a few and see them used one at a time
    for (int round = 0; round < 200; round++) traffic_cycle((round % 3 == 0) ? 30 : 0, 0);
    if (cov_one_pool_ready == 0) fail("never ran with one pool dry");
    cap = USABLE_DESCS;
    drain();
  endtask

  // Random traffic with random removals, close to full
  task automatic test_random(input int cycles);
    queue_span   = NUM_QUEUES;
    random_lanes = 1'b1;
    for (int phase = 0; phase < 4; phase++) begin
      case (phase)
        0: set_traffic(60, 50, 90, 4);
        1: set_traffic(100, 20, 100, 40);
        2: set_traffic(90, 90, 70, 0);
        default: set_traffic(100, 60, 100, 12);
      endcase
      for (int t = 0; t < cycles / 4; t++) traffic_cycle(remove_pct, decide_pct);
    end
    drain();
  endtask

  // Reset with every queue holding copies, then traffic
  task automatic test_reset_full();
    int guard;
    queue_span   = NUM_QUEUES;
    random_lanes = 1'b1;
    set_traffic(0, 0, 100, 0);
    for (int round = 0; round < 3; round++)
      for (int queue = 0; queue < NUM_QUEUES; queue++) decide(queue, urange(0, 1), 0);
    guard = 0;
    while (outstanding != appended - removed || lane_fifo[0].size() + lane_fifo[1].size() != 0) begin
      traffic_cycle(0, 0);
      guard = guard + 1;
      if (guard > 1000) $fatal(1, "fill stuck");
    end
    set_traffic(100, 40, 100, 8);
    repeat (50) traffic_cycle(remove_pct, decide_pct);
    for (int queue = 0; queue < NUM_QUEUES; queue++)
      if (queue_stored[queue] == 0) decide(queue, 0, 0);
    repeat (10) traffic_cycle(0, 0);
    apply_reset();
    wait_init();
    for (int queue = 0; queue < NUM_QUEUES; queue++)
      if (q_ready[queue]) fail($sformatf("queue %0d not empty after reset", queue));

    // Every descriptor is free again
    appended = 0;
    removed = 0;
    cap = USABLE_DESCS;
    for (int copy = 0; copy < USABLE_DESCS; copy++)
      decide(urange(0, NUM_QUEUES - 1), urange(0, 1), 0);
    guard = 0;
    while (appended < USABLE_DESCS) begin
      traffic_cycle(0, 0);
      guard = guard + 1;
      if (guard > 4 * USABLE_DESCS) $fatal(1, "only %0d descriptors after reset", appended);
    end
    drain();
    test_random(2000);
  endtask

  // Link memory against an array, with both write lanes and all read banks
  task automatic test_link();
    logic [CELL_W-1:0] links       [NUM_CELLS];
    bit                written     [NUM_CELLS];
    logic [CELL_W-1:0] expect_data [NUM_BANKS];
    bit                expect_valid[NUM_BANKS];
    for (int index = 0; index < NUM_CELLS; index++) written[index] = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) expect_valid[bank] = 1'b0;
    for (int t = 0; t < 4000; t++) begin
      int bank0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (expect_valid[bank] && lnk_rd_data[bank*CELL_W+:CELL_W] !== expect_data[bank])
          fail($sformatf(
               "link bank %0d: want %0h, saw %0h",
               bank,
               expect_data[bank],
               lnk_rd_data[bank*CELL_W+:CELL_W]
               ));
        expect_valid[bank] = 1'b0;
      end
      lnk_wr_valid = '0;
      lnk_rd_en = '0;
      bank0 = -1;
      for (int lane = 0; lane < L; lane++) begin
        if (urange(0, 3) != 0) begin
          logic [CELL_W-1:0] addr;
          addr = $urandom;
          if (addr[1:0] == bank0) addr[1:0] = addr[1:0] + 1'b1;
          lnk_wr_valid[lane] = 1'b1;
          lnk_wr_addr[lane*CELL_W+:CELL_W] = addr;
          lnk_wr_data[lane*CELL_W+:CELL_W] = $urandom;
          bank0 = addr[1:0];
        end
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (urange(0, 1) != 0) begin
          logic [CELL_W-1:0] addr;
          int tries;
          tries = 0;
          do begin
            addr = $urandom;
            addr[1:0] = bank[1:0];
            tries++;
          end while (!written[addr] && tries < 16);
          // Read back a link written this cycle now and then
          for (int lane = 0; lane < L; lane++)
          if (lnk_wr_valid[lane] && lnk_wr_addr[lane*CELL_W+:2] == bank && urange(0, 3) == 0)
            addr = lnk_wr_addr[lane*CELL_W+:CELL_W];
          lnk_rd_en[bank] = 1'b1;
          lnk_rd_addr[bank*CELL_W+:CELL_W] = addr;
        end
      end

      // Model: a read sees the write of its own cycle
      for (int lane = 0; lane < L; lane++) begin
        if (lnk_wr_valid[lane]) begin
          links[lnk_wr_addr[lane*CELL_W+:CELL_W]]   = lnk_wr_data[lane*CELL_W+:CELL_W];
          written[lnk_wr_addr[lane*CELL_W+:CELL_W]] = 1'b1;
        end
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (lnk_rd_en[bank] && written[lnk_rd_addr[bank*CELL_W+:CELL_W]]) begin
          expect_valid[bank] = 1'b1;
          expect_data[bank]  = links[lnk_rd_addr[bank*CELL_W+:CELL_W]];
        end
      end
      step();
    end
    idle_inputs();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    cycle = 0;
    errors = 0;
    appended = 0;
    removed = 0;
    cov_same_subq_remove = 0;
    cov_same_subq_read = 0;
    cov_same_subq_fill = 0;
    cov_same_pool_removal = 0;
    cov_both_append_one_queue = 0;
    cov_one_pool_ready = 0;
    cap = USABLE_DESCS;
    queue_span = NUM_QUEUES;
    random_lanes = 1'b1;
    set_traffic(50, 50, 100, 4);
    watchdog_limit = 200000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    void'($value$plusargs("WATCHDOG=%d", watchdog_limit));
    app_queue = '0;
    app_lane = '0;
    app_first_cell = '0;
    app_length = '0;
    app_copies = '0;
    app_charge = '0;
    app_group = '0;
    app_seq = '0;
    lnk_wr_addr = '0;
    lnk_wr_data = '0;
    lnk_rd_addr = '0;
    rm_queue = '0;
    rst_n = 1'b0;
    @(negedge clk);
    apply_reset();
    wait_init();

    case (test_name)
      "short_subqueue":    test_short_subqueue();
      "both_appends":      test_both_appends();
      "removals_one_pool": test_removals_one_pool();
      "sequence_merge":    test_sequence_merge();
      "exhaust":           test_exhaust();
      "random":            test_random(8000);
      "random_long":       test_random(30000);
      "reset_full":        test_reset_full();
      "link":              test_link();
      default:             $fatal(1, "unknown test %s", test_name);
    endcase

    $display("appended %0d removed %0d", appended, removed);
    $display("coverage: append meets removal %0d, refill read %0d, refill return %0d",
             cov_same_subq_remove, cov_same_subq_read, cov_same_subq_fill);
    $display("coverage: one-pool removals %0d, one-queue appends %0d, one-pool ready %0d",
             cov_same_pool_removal, cov_both_append_one_queue, cov_one_pool_ready);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
