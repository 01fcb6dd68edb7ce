// =============================================================================
// tb_multicast.sv : unit testbench for replication and reference counts
// =============================================================================
`include "ick_defs.vh"

module tb_multicast #(
    `include "ick_params.vh"
) ();

  localparam L = `ICK_LANES;
  localparam WATCHDOG_CYCLES = 200000;
  localparam INIT_LIMIT = NUM_CELLS / 2 + 64;
  localparam POOL = 32;
  localparam RING = 4;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg  [                L-1:0] cmp_valid = '0;
  wire [                L-1:0] cmp_ready;
  reg  [         L*CELL_W-1:0] cmp_first_cell = '0;
  reg  [          L*LEN_W-1:0] cmp_length = '0;
  reg  [      L*NUM_PORTS-1:0] cmp_dest = '0;
  reg  [        L*CLASS_W-1:0] cmp_class = '0;
  reg  [L*NUM_PORTS*SEQ_W-1:0] cmp_seq = '0;
  reg  [                L-1:0] cmp_charge = '0;
  reg  [        L*GROUP_W-1:0] cmp_group = '0;
  reg  [         L*COPY_W-1:0] cmp_copies = '0;

  wire [                L-1:0] app_valid;
  reg  [                L-1:0] app_ready = '0;
  wire [        L*QUEUE_W-1:0] app_queue;
  wire [                L-1:0] app_lane;
  wire [         L*CELL_W-1:0] app_first_cell;
  wire [          L*LEN_W-1:0] app_length;
  wire [         L*COPY_W-1:0] app_copies;
  wire [                L-1:0] app_charge;
  wire [        L*GROUP_W-1:0] app_group;
  wire [          L*SEQ_W-1:0] app_seq;

  reg  [                L-1:0] deq_valid = '0;
  reg  [         L*PORT_W-1:0] deq_port = '0;
  reg  [        L*CLASS_W-1:0] deq_class = '0;
  reg  [         L*CELL_W-1:0] deq_cell = '0;
  reg  [                L-1:0] deq_eop = '0;
  reg  [         L*COPY_W-1:0] deq_copies = '0;
  reg  [                L-1:0] deq_charge = '0;
  reg  [        L*GROUP_W-1:0] deq_group = '0;

  wire [                L-1:0] rel_valid;
  wire [        L*QUEUE_W-1:0] rel_queue;
  wire [         L*CELL_W-1:0] rel_cell;
  wire [                L-1:0] rel_last;
  wire [                L-1:0] rel_eop;
  wire [                L-1:0] rel_charge;
  wire [        L*GROUP_W-1:0] rel_group;
  wire                         init_done;

  ick_multicast #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .cmp_valid     (cmp_valid),
      .cmp_ready     (cmp_ready),
      .cmp_first_cell(cmp_first_cell),
      .cmp_length    (cmp_length),
      .cmp_dest      (cmp_dest),
      .cmp_class     (cmp_class),
      .cmp_seq       (cmp_seq),
      .cmp_charge    (cmp_charge),
      .cmp_group     (cmp_group),
      .cmp_copies    (cmp_copies),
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
      .deq_valid     (deq_valid),
      .deq_port      (deq_port),
      .deq_class     (deq_class),
      .deq_cell      (deq_cell),
      .deq_eop       (deq_eop),
      .deq_copies    (deq_copies),
      .deq_charge    (deq_charge),
      .deq_group     (deq_group),
      .rel_valid     (rel_valid),
      .rel_queue     (rel_queue),
      .rel_cell      (rel_cell),
      .rel_last      (rel_last),
      .rel_eop       (rel_eop),
      .rel_charge    (rel_charge),
      .rel_group     (rel_group)
  );

  // ===========================================================================
  // Test settings
  // ===========================================================================
  string test_name;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  // Record traffic
  int unsigned record_rate[L];  // percent of cycles offering a record
  int unsigned multicast_rate[L];  // percent of records with several copies
  int unsigned full_fanout[L];  // percent of multicast records to every port
  int unsigned ready_rate = 100;  // percent of cycles with app_ready[0]
  int unsigned ready_pair = 100;  // percent of those also raising app_ready[1]
  bit records_on = 0;

  // Dequeue traffic
  int unsigned deq_rate = 0;  // percent per lane
  int unsigned pair_rate = 0;  // percent of lane 1 picks that copy lane 0
  int unsigned store_rate = 50;  // percent per free pool cell per cycle
  int unsigned deq_multicast = 50;  // percent of stored cells with several copies
  bit dequeues_on = 0;

  // ===========================================================================
  // Independent model of the expansion
  // ===========================================================================
  typedef struct packed {
    logic [QUEUE_W-1:0] queue;
    logic [SEQ_W-1:0]   seq;
    logic [CELL_W-1:0]  first_cell;
    logic [LEN_W-1:0]   length;
    logic [COPY_W-1:0]  copies;
    logic               charge;
    logic [GROUP_W-1:0] group;
    logic [31:0]        record;
  } append_t;

  append_t     expect_q                 [0:L*NUM_QUEUES-1] [$];
  int unsigned expect_count = 0;
  int unsigned record_id                [               L];
  int unsigned appends_seen = 0;
  int unsigned records_sent = 0;
  int unsigned double_from_one_lane = 0;
  int unsigned cross_record_pairs = 0;
  int unsigned lane1_gap = 0;
  int unsigned lane1_gap_max = 0;

  function automatic [NUM_PORTS-1:0] random_dest(input int unsigned lane);
    logic [NUM_PORTS-1:0] dest;
    int unsigned size;
    int unsigned port;
    int unsigned chosen;
    dest = '0;
    if (($urandom % 100) >= multicast_rate[lane]) begin
      size = 1;
    end else if (($urandom % 100) < full_fanout[lane]) begin
      size = NUM_PORTS;
    end else begin
      size = 2 + ($urandom % (NUM_PORTS - 1));
    end
    chosen = 0;
    while (chosen < size) begin
      port = $urandom % NUM_PORTS;
      if (!dest[port]) chosen++;
      dest[port] = 1'b1;
    end
    return dest;
  endfunction

  task automatic drive_record(input int unsigned lane);
    logic [NUM_PORTS-1:0] dest;
    logic [NUM_PORTS*SEQ_W-1:0] seq;
    dest = random_dest(lane);
    for (int p = 0; p < NUM_PORTS; p++) seq[p*SEQ_W+:SEQ_W] = $urandom;
    cmp_valid[lane] <= 1'b1;
    cmp_dest[lane*NUM_PORTS+:NUM_PORTS] <= dest;
    cmp_copies[lane*COPY_W+:COPY_W] <= $countones(dest);
    cmp_seq[lane*NUM_PORTS*SEQ_W+:NUM_PORTS*SEQ_W] <= seq;
    cmp_first_cell[lane*CELL_W+:CELL_W] <= $urandom;
    cmp_length[lane*LEN_W+:LEN_W] <= 1 + ($urandom % MAX_PKT_CELLS);
    cmp_class[lane*CLASS_W+:CLASS_W] <= $urandom % NUM_CLASSES;
    cmp_charge[lane] <= $urandom;
    cmp_group[lane*GROUP_W+:GROUP_W] <= $urandom % NUM_GROUPS;
  endtask

  // Expected appends of an accepted record, one per destination port
  task automatic accept_record(input int unsigned lane);
    logic [NUM_PORTS-1:0] dest;
    append_t entry;
    dest = cmp_dest[lane*NUM_PORTS+:NUM_PORTS];
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (dest[p]) begin
        entry.queue      = p * NUM_CLASSES + cmp_class[lane*CLASS_W+:CLASS_W];
        entry.seq        = cmp_seq[(lane*NUM_PORTS+p)*SEQ_W+:SEQ_W];
        entry.first_cell = cmp_first_cell[lane*CELL_W+:CELL_W];
        entry.length     = cmp_length[lane*LEN_W+:LEN_W];
        entry.copies     = cmp_copies[lane*COPY_W+:COPY_W];
        entry.charge     = cmp_charge[lane];
        entry.group      = cmp_group[lane*GROUP_W+:GROUP_W];
        entry.record     = record_id[lane];
        expect_q[lane*NUM_QUEUES+entry.queue].push_back(entry);
        expect_count++;
      end
    end
    record_id[lane]++;
    records_sent++;
  endtask

  // Checks one append against the head of its lane and queue
  task automatic check_append(input int unsigned port, output logic [31:0] record);
    append_t     seen;
    append_t     want;
    int unsigned lane;
    int unsigned slot;
    lane            = app_lane[port];
    seen.queue      = app_queue[port*QUEUE_W+:QUEUE_W];
    seen.seq        = app_seq[port*SEQ_W+:SEQ_W];
    seen.first_cell = app_first_cell[port*CELL_W+:CELL_W];
    seen.length     = app_length[port*LEN_W+:LEN_W];
    seen.copies     = app_copies[port*COPY_W+:COPY_W];
    seen.charge     = app_charge[port];
    seen.group      = app_group[port*GROUP_W+:GROUP_W];
    record          = '1;
    if (seen.queue >= NUM_QUEUES) begin
      $error("cycle %0d: append on port %0d to queue %0d out of range", cycle, port, seen.queue);
      errors++;
      return;
    end
    slot = lane * NUM_QUEUES + seen.queue;
    if (expect_q[slot].size() == 0) begin
      $error("cycle %0d: unexpected append on port %0d, lane %0d queue %0d seq %0h", cycle, port,
             lane, seen.queue, seen.seq);
      errors++;
      return;
    end
    want = expect_q[slot].pop_front();
    expect_count--;
    record = want.record;
    seen.record = want.record;
    if (seen !== want) begin
      $error("cycle %0d: append on port %0d lane %0d queue %0d: seen %p, expected %p", cycle, port,
             lane, seen.queue, seen, want);
      errors++;
    end
    appends_seen++;
  endtask

  // ===========================================================================
  // Independent model of the reference counts
  // ===========================================================================
  typedef enum int {
    CELL_FREE,
    CELL_STORED,
    CELL_DONE
  } cell_state_t;

  typedef struct packed {
    logic               valid;
    logic [QUEUE_W-1:0] queue;
    logic [CELL_W-1:0]  cell_ptr;
    logic               eop;
    logic               charge;
    logic [GROUP_W-1:0] group;
    logic               last;
  } release_t;

  logic        [CELL_W-1:0] pool_cell             [POOL];
  cell_state_t              pool_state            [POOL];
  int unsigned              pool_copies           [POOL];
  int unsigned              pool_departed         [POOL];
  int unsigned              pool_free_at          [POOL];
  release_t                 expect_rel            [RING] [L];
  bit                       expect_pair           [RING];
  int unsigned              released = 0;
  int unsigned              departures = 0;
  int unsigned              pair_events = 0;
  int unsigned              pair_last_events = 0;
  int unsigned              cross_bank_events = 0;
  int unsigned              back_to_back = 0;
  logic        [CELL_W-1:0] last_cell             [   L];
  bit                       last_multi            [   L];

  function automatic bit unique_cell(input logic [CELL_W-1:0] cell_ptr, input int count);
    for (int k = 0; k < count; k++) if (pool_cell[k] == cell_ptr) return 0;
    return 1;
  endfunction

  task automatic fill_pool();
    logic [CELL_W-1:0] cell_ptr;
    bit                fresh;
    for (int k = 0; k < POOL; k++) begin
      do begin
        cell_ptr = $urandom;
        cell_ptr[BANK_W-1:0] = k % NUM_BANKS;
        fresh = unique_cell(cell_ptr, k);
      end while (!fresh);
      pool_cell[k]     = cell_ptr;
      pool_state[k]    = CELL_FREE;
      pool_free_at[k]  = 0;
      pool_departed[k] = 0;
      pool_copies[k]   = 0;
    end
  endtask

  function automatic int unsigned remaining(input int k);
    return pool_copies[k] - pool_departed[k];
  endfunction

  function automatic int pick_cell(input int other, input bit other_multi,
                                   input logic [BANK_W-1:0] other_bank);
    int start;
    int k;
    start = $urandom % POOL;
    for (int n = 0; n < POOL; n++) begin
      k = (start + n) % POOL;
      if (k == other) continue;
      if (pool_state[k] != CELL_STORED || remaining(k) == 0) continue;
      if (other >= 0 && other_multi && pool_copies[k] > 1 && pool_cell[k][BANK_W-1:0] == other_bank)
        continue;
      return k;
    end
    return -1;
  endfunction

  task automatic store_cells();
    for (int k = 0; k < POOL; k++) begin
      if (pool_state[k] != CELL_STORED && cycle >= pool_free_at[k] &&
          ($urandom % 100) < store_rate) begin
        pool_state[k]    = CELL_STORED;
        pool_departed[k] = 0;
        if (($urandom % 100) < deq_multicast) pool_copies[k] = 2 + ($urandom % (NUM_PORTS - 1));
        else pool_copies[k] = 1;
      end
    end
  endtask

  // Picks this cycle's departures and the releases they must cause
  task automatic drive_dequeues(input int slot);
    int                     pick       [L];
    logic     [ PORT_W-1:0] port       [L];
    logic     [CLASS_W-1:0] class_code;
    release_t               rel        [L];
    bit                     paired;
    bit                     can_pair;
    int                     k;

    pick[0] = -1;
    pick[1] = -1;
    if (dequeues_on) begin
      store_cells();
      if (($urandom % 100) < deq_rate) pick[0] = pick_cell(-1, 1'b0, '0);
      if (($urandom % 100) < deq_rate) begin
        can_pair = (pick[0] >= 0) && (pool_copies[pick[0]] > 1);
        if (can_pair) can_pair = remaining(pick[0]) >= 2;
        if (can_pair && ($urandom % 100) < pair_rate) pick[1] = pick[0];
        else if (pick[0] >= 0)
          pick[1] = pick_cell(pick[0], pool_copies[pick[0]] > 1, pool_cell[pick[0]][BANK_W-1:0]);
        else pick[1] = pick_cell(-1, 1'b0, '0);
      end
    end
    paired  = (pick[0] >= 0) && (pick[0] == pick[1]);
    port[0] = $urandom % NUM_PORTS;
    port[1] = (port[0] + 1) % NUM_PORTS;

    for (int lane = 0; lane < L; lane++) begin
      rel[lane] = '0;
      k = pick[lane];
      deq_valid[lane] <= (k >= 0);
      if (k >= 0) begin
        class_code         = $urandom % NUM_CLASSES;
        rel[lane].valid    = 1'b1;
        rel[lane].cell_ptr = pool_cell[k];
        rel[lane].queue    = port[lane] * NUM_CLASSES + class_code;
        rel[lane].eop      = $urandom;
        rel[lane].charge   = $urandom;
        rel[lane].group    = $urandom % NUM_GROUPS;
        deq_port[lane*PORT_W+:PORT_W]    <= port[lane];
        deq_class[lane*CLASS_W+:CLASS_W] <= class_code;
        deq_cell[lane*CELL_W+:CELL_W]    <= pool_cell[k];
        deq_eop[lane]                    <= rel[lane].eop;
        deq_copies[lane*COPY_W+:COPY_W]  <= pool_copies[k];
        deq_charge[lane]                 <= rel[lane].charge;
        deq_group[lane*GROUP_W+:GROUP_W] <= rel[lane].group;

        if (pool_copies[k] > 1 && ((last_multi[0] && last_cell[0] == pool_cell[k]) ||
                                   (last_multi[1] && last_cell[1] == pool_cell[k])))
          back_to_back++;

        pool_departed[k]++;
        departures++;
        if (pool_departed[k] == pool_copies[k]) begin
          rel[lane].last  = 1'b1;
          pool_state[k]   = CELL_DONE;
          pool_free_at[k] = cycle + 3;
        end
      end
    end

    if (paired) begin
      pair_events++;
      if (rel[1].last) pair_last_events++;
    end else if (pick[0] >= 0 && pick[1] >= 0) begin
      if ((rel[0].last && pool_copies[pick[0]] > 1) || (rel[1].last && pool_copies[pick[1]] > 1))
        cross_bank_events++;
    end

    for (int lane = 0; lane < L; lane++) begin
      last_cell[lane] = (pick[lane] >= 0) ? pool_cell[pick[lane]] : '1;
      last_multi[lane] = (pick[lane] >= 0) && pool_copies[pick[lane]] > 1;
      expect_rel[slot][lane] = rel[lane];
    end
    expect_pair[slot] = paired;
  endtask

  task automatic check_releases(input int slot);
    release_t want;
    int       lasts;
    lasts = 0;
    for (int lane = 0; lane < L; lane++) begin
      want = expect_rel[slot][lane];
      if (rel_valid[lane] !== want.valid) begin
        $error("cycle %0d: rel_valid[%0d] is %b, expected %b", cycle, lane, rel_valid[lane],
               want.valid);
        errors++;
      end else if (want.valid) begin
        if (rel_cell[lane*CELL_W+:CELL_W] !== want.cell_ptr ||
            rel_queue[lane*QUEUE_W+:QUEUE_W] !== want.queue || rel_eop[lane] !== want.eop ||
            rel_charge[lane] !== want.charge ||
            rel_group[lane*GROUP_W+:GROUP_W] !== want.group) begin
          $error("cycle %0d: release on lane %0d: cell %0d queue %0d, expected cell %0d queue %0d",
                 cycle, lane, rel_cell[lane*CELL_W+:CELL_W], rel_queue[lane*QUEUE_W+:QUEUE_W],
                 want.cell_ptr, want.queue);
          errors++;
        end
        if (rel_last[lane]) lasts++;
        if (!expect_pair[slot] && rel_last[lane] !== want.last) begin
          $error("cycle %0d: cell %0d on lane %0d rel_last %b, expected %b", cycle, want.cell_ptr,
                 lane, rel_last[lane], want.last);
          errors++;
        end
      end
    end
    if (expect_pair[slot] && lasts != int'(expect_rel[slot][1].last)) begin
      $error("cycle %0d: cell %0d dequeued on both lanes released %0d times, expected %0d", cycle,
             expect_rel[slot][1].cell_ptr, lasts, expect_rel[slot][1].last);
      errors++;
    end
    if (lasts != 0) released += lasts;
  endtask

  task automatic clear_models();
    for (int k = 0; k < L * NUM_QUEUES; k++) expect_q[k].delete();
    expect_count = 0;
    for (int k = 0; k < POOL; k++) begin
      pool_state[k]   = CELL_FREE;
      pool_free_at[k] = 0;
    end
    for (int s = 0; s < RING; s++) begin
      expect_pair[s] = 1'b0;
      for (int lane = 0; lane < L; lane++) expect_rel[s][lane] = '0;
    end
    for (int lane = 0; lane < L; lane++) begin
      last_cell[lane]  = '1;
      last_multi[lane] = 1'b0;
    end
  endtask

  // ===========================================================================
  // Per-cycle stimulus and checks
  // ===========================================================================
  bit          checks_on = 0;
  bit          reset_request = 0;
  bit          last_check = 0;
  logic [31:0] record_port0;
  logic [31:0] record_port1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (checks_on) begin
      // Releases due in this cycle
      check_releases(cycle % RING);

      // Appends
      record_port0 = '1;
      record_port1 = '1;
      if (app_valid[0] && app_ready[0]) check_append(0, record_port0);
      if (app_valid[1] && app_ready[1]) begin
        check_append(1, record_port1);
        if (app_lane[0] == app_lane[1]) begin
          double_from_one_lane++;
          if (record_port0 > record_port1) begin
            $error("cycle %0d: newer append of lane %0d on port 0", cycle, app_lane[0]);
            errors++;
          end
          if (record_port0 != record_port1) cross_record_pairs++;
        end
      end
      if (cmp_valid[1]) begin
        lane1_gap = (app_valid[0] && app_ready[0] && app_lane[0]) ||
                    (app_valid[1] && app_ready[1] && app_lane[1]) ? 0 : lane1_gap + 1;
        if (lane1_gap > lane1_gap_max) lane1_gap_max = lane1_gap;
      end

      if (reset_request) begin
        // Cut every input at the edge that lowers rst_n, as the neighbours do.
        rst_n     <= 1'b0;
        cmp_valid <= '0;
        deq_valid <= '0;
        app_ready <= '0;
        for (int lane = 0; lane < L; lane++) begin
          expect_rel[(cycle+2)%RING][lane] = '0;
          expect_rel[(cycle+3)%RING][lane] = '0;
        end
        checks_on     = 0;
        reset_request = 0;
        last_check    = 1;
      end else begin
        // Completion records
        for (int lane = 0; lane < L; lane++) begin
          if (cmp_valid[lane] && cmp_ready[lane]) accept_record(lane);
          if (!cmp_valid[lane] || cmp_ready[lane]) begin
            if (records_on && ($urandom % 100) < record_rate[lane]) drive_record(lane);
            else cmp_valid[lane] <= 1'b0;
          end
        end

        // Append backpressure
        if (($urandom % 100) < ready_rate)
          app_ready <= (($urandom % 100) < ready_pair) ? 2'b11 : 2'b01;
        else app_ready <= 2'b00;

        // Dequeues, released three edges later
        drive_dequeues((cycle + 3) % RING);
      end
    end else if (last_check) begin
      check_releases(cycle % RING);
      last_check = 0;
    end
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic start_after_reset();
    int waited;
    waited = 0;
    rst_n <= 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    while (!init_done) begin
      @(posedge clk);
      waited++;
      if (waited > INIT_LIMIT) begin
        $fatal(1, "init_done not high %0d cycles after reset", INIT_LIMIT);
      end
    end
    clear_models();
    checks_on = 1;
  endtask

  // Stops new work and lets every expected append and release come out
  task automatic drain();
    records_on  = 0;
    dequeues_on = 0;
    ready_rate  = 100;
    ready_pair  = 100;
    wait_cycles(200);
    if (expect_count != 0) begin
      $error("%0d expected appends never seen", expect_count);
      errors++;
    end
    if (cmp_valid != '0 || app_valid != '0) begin
      $error("records still pending after the drain");
      errors++;
    end
  endtask

  task automatic mid_traffic_reset();
    reset_request = 1;
    wait (!checks_on);
    wait_cycles(5);
    if (app_valid != '0 || rel_valid != '0 || init_done) begin
      $error("outputs active during reset");
      errors++;
    end
    start_after_reset();
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "append_random";
    for (int lane = 0; lane < L; lane++) begin
      record_rate[lane]    = 70;
      multicast_rate[lane] = 30;
      full_fanout[lane]    = 10;
      record_id[lane]      = 0;
    end
    fill_pool();
    clear_models();
    start_after_reset();

    case (test_name)
      "init_time": begin
        // start_after_reset has bounded the sweep
        records_on  = 1;
        dequeues_on = 1;
        deq_rate    = 50;
        wait_cycles(500);
      end

      "append_unicast_rate": begin
        record_rate[0]    = 100;
        record_rate[1]    = 100;
        multicast_rate[0] = 0;
        multicast_rate[1] = 0;
        records_on        = 1;
        wait_cycles(50);
        appends_seen = 0;
        wait_cycles(1000);
        if (appends_seen < 1990) begin
          $error("%0d unicast appends in 1000 cycles, expected 2000", appends_seen);
          errors++;
        end
      end

      "append_one_lane": begin
        // A lane that falls behind catches up two records a cycle.
        record_rate[0]    = 100;
        record_rate[1]    = 0;
        multicast_rate[0] = 0;
        ready_rate        = 60;
        records_on        = 1;
        wait_cycles(3000);
        if (cross_record_pairs == 0) begin
          $error("no cycle appended two records of one lane");
          errors++;
        end
      end

      "append_random": begin
        ready_rate = 70;
        ready_pair = 60;
        records_on = 1;
        wait_cycles(6000);
      end

      "append_multicast": begin
        for (int lane = 0; lane < L; lane++) begin
          record_rate[lane]    = 90;
          multicast_rate[lane] = 90;
          full_fanout[lane]    = 30;
        end
        ready_rate = 85;
        ready_pair = 70;
        records_on = 1;
        wait_cycles(6000);
      end

      "append_fair": begin
        // Full fan-out on lane 0 must not hold lane 1 back.
        record_rate[0]    = 100;
        multicast_rate[0] = 100;
        full_fanout[0]    = 100;
        record_rate[1]    = 100;
        multicast_rate[1] = 0;
        records_on        = 1;
        wait_cycles(100);
        lane1_gap_max = 0;
        wait_cycles(2000);
        if (lane1_gap_max > 3) begin
          $error("lane 1 waited %0d cycles for an append", lane1_gap_max);
          errors++;
        end
      end

      "refcount_random": begin
        deq_rate = 80;
        pair_rate = 20;
        dequeues_on = 1;
        wait_cycles(8000);
      end

      "refcount_pairs": begin
        deq_rate      = 100;
        pair_rate     = 80;
        deq_multicast = 90;
        dequeues_on   = 1;
        wait_cycles(8000);
      end

      "refcount_dense": begin
        // Few stored cells, so one cell departs cycle after cycle.
        deq_rate      = 100;
        pair_rate     = 30;
        deq_multicast = 100;
        store_rate    = 3;
        dequeues_on   = 1;
        wait_cycles(8000);
      end

      "reset_mid_traffic": begin
        ready_rate  = 80;
        ready_pair  = 60;
        deq_rate    = 90;
        pair_rate   = 30;
        records_on  = 1;
        dequeues_on = 1;
        for (int round = 0; round < 3; round++) begin
          wait_cycles(300 + $urandom % 300);
          mid_traffic_reset();
          records_on  = 1;
          dequeues_on = 1;
        end
        wait_cycles(2000);
      end

      default: $fatal(1, "unknown test %s", test_name);
    endcase

    drain();

    $display("records %0d appends %0d double %0d cross-record %0d departures %0d released %0d",
             records_sent, appends_seen, double_from_one_lane, cross_record_pairs, departures,
             released);
    $display("pairs %0d pair-last %0d cross-bank %0d back-to-back %0d lane1-gap %0d", pair_events,
             pair_last_events, cross_bank_events, back_to_back, lane1_gap_max);
    if (test_name.substr(0, 7) == "refcount" || test_name == "reset_mid_traffic") begin
      if (released == 0 || back_to_back == 0 || cross_bank_events == 0) begin
        $error("dequeue coverage missing");
        errors++;
      end
      if (test_name != "refcount_dense" && pair_last_events == 0) begin
        $error("no cell released by two copies in one cycle");
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    wait_cycles(WATCHDOG_CYCLES);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
