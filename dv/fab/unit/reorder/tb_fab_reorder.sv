// =============================================================================
// tb_fab_reorder.sv : unit testbench for the reorder unit
// =============================================================================
`include "ick_fab_defs.vh"

module tb_fab_reorder #(
    parameter int NUM_NODES = 8,
    parameter int WINDOW    = 16,
    parameter int DATA_W    = 32
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int NUM_LINKS = 4;
  localparam int L = `ICK_FAB_LANES;
  localparam int NODE_W = $clog2(NUM_NODES);
  localparam int WINDOW_W = $clog2(WINDOW);
  localparam int OCC_W = WINDOW_W + 1;
  localparam int SEQ_W = `ICK_FAB_COUNT_W;
  localparam int TIME_W = `ICK_FAB_TIME_W;
  localparam int DROP_W = `ICK_FAB_DROP_W;
  localparam int SEQ_MOD = 1 << SEQ_W;
  localparam int NONE = -1;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic [    TIME_W-1:0] cfg_loss_timeout = 16'd100;
  logic [         L-1:0] arrival_valid = '0;
  wire                   arrival_ready;
  logic [  L*NODE_W-1:0] arrival_src = '0;
  logic [   L*SEQ_W-1:0] arrival_seq = '0;
  logic [         L-1:0] arrival_eop = '0;
  logic [  L*DATA_W-1:0] arrival_data = '0;
  logic [ NUM_NODES-1:0] rx_flow_up = '1;
  logic                  flush_valid = 1'b0;
  logic [    NODE_W-1:0] flush_src = '0;
  logic                  sent_valid = 1'b0;
  logic [    NODE_W-1:0] sent_src = '0;
  logic [     SEQ_W-1:0] sent_count = '0;
  wire  [         L-1:0] m_rx_valid;
  logic [         L-1:0] m_rx_ready = '0;
  wire  [  L*NODE_W-1:0] m_rx_src;
  wire  [         L-1:0] m_rx_eop;
  wire  [  L*DATA_W-1:0] m_rx_data;
  wire  [         L-1:0] free_valid;
  wire  [  L*NODE_W-1:0] free_src;
  wire  [     SEQ_W-1:0] flushed_expected;
  wire  [         L-1:0] release_valid;
  wire  [  L*NODE_W-1:0] release_src;
  wire                   skip_valid;
  wire  [    NODE_W-1:0] skip_src;
  wire  [         L-1:0] drop_valid;
  wire  [  L*NODE_W-1:0] drop_src;
  wire  [  L*DROP_W-1:0] drop_cause;
  wire                   flushed_valid;
  wire  [    NODE_W-1:0] flushed_src;
  wire  [     OCC_W-1:0] flushed_cells;

  always #5 clk = ~clk;

  ick_fab_reorder #(
      .NUM_NODES(NUM_NODES),
      .NUM_LINKS(NUM_LINKS),
      .WINDOW   (WINDOW),
      .DATA_W   (DATA_W)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_loss_timeout(cfg_loss_timeout),
      .arrival_valid   (arrival_valid),
      .arrival_ready   (arrival_ready),
      .arrival_src     (arrival_src),
      .arrival_seq     (arrival_seq),
      .arrival_eop     (arrival_eop),
      .arrival_data    (arrival_data),
      .rx_flow_up      (rx_flow_up),
      .flush_valid     (flush_valid),
      .flush_src       (flush_src),
      .sent_valid      (sent_valid),
      .sent_src        (sent_src),
      .sent_count      (sent_count),
      .m_rx_valid      (m_rx_valid),
      .m_rx_ready      (m_rx_ready),
      .m_rx_src        (m_rx_src),
      .m_rx_eop        (m_rx_eop),
      .m_rx_data       (m_rx_data),
      .free_valid      (free_valid),
      .free_src        (free_src),
      .release_valid   (release_valid),
      .release_src     (release_src),
      .skip_valid      (skip_valid),
      .skip_src        (skip_src),
      .drop_valid      (drop_valid),
      .drop_src        (drop_src),
      .drop_cause      (drop_cause),
      .flushed_valid   (flushed_valid),
      .flushed_src     (flushed_src),
      .flushed_cells   (flushed_cells),
      .flushed_expected(flushed_expected)
  );

  // ===========================================================================
  // Test knobs
  // ===========================================================================
  string test_name;
  int    run_cycles = 4000;
  int    active_sources = NUM_NODES;
  int    send_percent = 100;
  bit    paced = 1'b0;
  int    delay_min = 1;
  int    delay_max = 1;
  int    loss_permille = 0;
  int    repeat_permille = 0;
  int    ready_percent = 100;
  int    stall_start = -1;
  int    stall_cycles = 0;
  int    sent_period = 0;
  int    timeout = 100;
  bit    check_timing_upper = 1'b0;
  bit    check_full_lanes = 1'b0;
  int    watchdog_cycles = 400000;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // Numbers are kept unwrapped per source; the unit sees their low 16 bits.
  // Per number the model records what happened to it. Expected lane data and
  // every allowed drop cause come from this record only.
  typedef enum int {
    UNSENT,
    SENT,
    STORED,
    DELIVERED,
    SKIPPED,
    FLUSH_PENDING,
    FLUSHED
  } fate_t;

  fate_t            fate         [NUM_NODES][int];
  logic [DATA_W-1:0] payload     [NUM_NODES][int];
  bit               eop_of       [NUM_NODES][int];
  int               known_at     [NUM_NODES][int];
  int               next_send    [NUM_NODES];
  int               base         [NUM_NODES];
  int               known_top    [NUM_NODES];
  int               last_out     [NUM_NODES];
  int               skip_scan    [NUM_NODES];
  int               freed        [NUM_NODES];
  int               delivered    [NUM_NODES];
  int               skips        [NUM_NODES];
  int               flushed      [NUM_NODES];
  int               frees        [NUM_NODES];
  int               flush_head   [NUM_NODES];
  bit               retired      [NUM_NODES];
  int               epoch        [NUM_NODES];
  int               cycle = 0;
  int               errors = 0;
  int               drops_by_cause[4];
  int               both_lanes_cycles = 0;
  int               measured_cycles = 0;
  int               ready_low_cycles = 0;
  int               lane0_cycles = 0;
  int               skip_delay_max = 0;
  int               skip_delay_min = 1 << 30;
  int               skipped_at     [NUM_NODES][int];

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  function automatic logic [DATA_W-1:0] make_payload(int source, int number);
    logic [31:0] word;
    word = {epoch[source][5:0], 5'(source), 5'($urandom_range(31)), number[15:0]};
    return word[DATA_W-1:0];
  endfunction

  function automatic bit is_newer(int a, int b);
    int delta = (a - b) & (SEQ_MOD - 1);
    return delta >= 1 && delta <= SEQ_MOD / 2;
  endfunction

  // A number becomes known when a later number is stored or the sent count
  // passes it
  function automatic void make_known(int source, int top, int at_edge);
    for (int number = known_top[source]; number < top; number++) begin
      if (!known_at[source].exists(number)) known_at[source][number] = at_edge;
    end
    if (top > known_top[source]) known_top[source] = top;
  endfunction

  function automatic fate_t fate_of(int source, int number);
    if (!fate[source].exists(number)) return UNSENT;
    return fate[source][number];
  endfunction

  // ===========================================================================
  // Fabric: delay, loss and repeats
  // ===========================================================================
  typedef struct {
    int due;
    int source;
    int number;
  } flight_t;

  flight_t flight[$];
  flight_t presented[L];
  bit      presented_valid[L];

  function automatic void launch(int source, int number, int delay);
    flight_t entry;
    entry.due = cycle + delay;
    entry.source = source;
    entry.number = number;
    flight.push_back(entry);
  endfunction

  function automatic void send_new(int source);
    int number = next_send[source];
    next_send[source]++;
    fate[source][number] = SENT;
    payload[source][number] = make_payload(source, number);
    eop_of[source][number] = ($urandom_range(3) == 0);
    if ($urandom_range(999) < loss_permille) return;
    launch(source, number, $urandom_range(delay_max, delay_min));
    if ($urandom_range(999) < repeat_permille) launch(source, number, $urandom_range(delay_max, delay_min) + 5);
  endfunction

  function automatic bit credit_left(int source);
    return !retired[source] && (next_send[source] - freed[source] < WINDOW);
  endfunction

  // ===========================================================================
  // Arrival checks
  // ===========================================================================
  // An arrival is decided by the model from the fate of its number. Where the
  // unit may already have chosen the original for release, either duplicate
  // or stale is accepted.
  typedef struct {
    bit valid;
    bit up;
    int source;
    int number;
  } taken_t;

  taken_t taken_last[L];

  task automatic check_arrival(int source, int number, bit up, bit dropped, int cause);
    fate_t now_fate = fate_of(source, number);
    bit    allow_store = 1'b0;
    bit    allow_stale = 1'b0;
    bit    allow_duplicate = 1'b0;
    bit    allow_window = 1'b0;
    if (!up) begin
      if (!dropped || cause != `ICK_FAB_DROP_FLOW_DOWN) begin
        fail($sformatf("source %0d number %0d: flow down but not dropped as FLOW_DOWN", source, number));
      end
      return;
    end
    case (now_fate)
      UNSENT: begin
        allow_window = ((number - base[source]) & (SEQ_MOD - 1)) < SEQ_MOD / 2;
        allow_stale  = !allow_window;
      end
      SENT: begin
        allow_store = (number >= base[source]);
        allow_stale = (number < base[source]);
      end
      STORED, FLUSH_PENDING: begin
        allow_duplicate = (now_fate == STORED);
        allow_stale = 1'b1;
      end
      DELIVERED, SKIPPED: allow_stale = 1'b1;
      FLUSHED: allow_store = 1'b1;
      default: ;
    endcase

    if (!dropped) begin
      if (!allow_store) fail($sformatf("source %0d number %0d stored, fate %s", source, number, now_fate.name()));
      fate[source][number] = STORED;
      make_known(source, number + 1, cycle);
    end else begin
      drops_by_cause[cause]++;
      case (cause)
        `ICK_FAB_DROP_STALE: if (!allow_stale) fail($sformatf("source %0d number %0d dropped STALE, fate %s", source, number, now_fate.name()));
        `ICK_FAB_DROP_DUPLICATE: if (!allow_duplicate) fail($sformatf("source %0d number %0d dropped DUPLICATE, fate %s", source, number, now_fate.name()));
        `ICK_FAB_DROP_WINDOW: if (!allow_window) fail($sformatf("source %0d number %0d dropped OUT_OF_WINDOW, fate %s", source, number, now_fate.name()));
        default: fail($sformatf("source %0d number %0d dropped FLOW_DOWN while up", source, number));
      endcase
    end
  endtask

  // ===========================================================================
  // Lane and event checks
  // ===========================================================================
  task automatic check_delivery(int source, logic eop, logic [DATA_W-1:0] data);
    int number = -1;
    for (int candidate = last_out[source] + 1; candidate < next_send[source]; candidate++) begin
      fate_t candidate_fate = fate_of(source, candidate);
      if ((candidate_fate == STORED || candidate_fate == FLUSH_PENDING) && payload[source][candidate] == data) begin
        number = candidate;
        break;
      end
      if (candidate_fate != SKIPPED && candidate_fate != FLUSHED && candidate_fate != FLUSH_PENDING) break;
    end
    if (number < 0) begin
      fail($sformatf("source %0d: lane data %h is not the next stored cell after %0d", source, data, last_out[source]));
      return;
    end
    if (eop !== eop_of[source][number]) fail($sformatf("source %0d number %0d: end-of-packet mark wrong", source, number));
    // A stored cell behind a skipped head is chosen in the cycle after the
    // skip, so it reaches its lane three cycles after the skip event
    if (check_timing_upper && skipped_at[source].exists(number - 1)
        && known_at[source].exists(number - 1) && cycle - skipped_at[source][number - 1] > 3) begin
      fail($sformatf("source %0d number %0d left %0d cycles after the skip before it", source, number,
                     cycle - skipped_at[source][number - 1]));
    end
    fate[source][number] = DELIVERED;
    last_out[source] = number;
    delivered[source]++;
  endtask

  task automatic note_skip(int source);
    int number = skip_scan[source];
    while (number < next_send[source] && fate_of(source, number) != SENT
           && fate_of(source, number) != FLUSH_PENDING) begin
      number++;
    end
    if (number >= next_send[source]) begin
      fail($sformatf("source %0d: skip of a number never sent (%0d)", source, number));
      return;
    end
    if (!known_at[source].exists(number)) begin
      fail($sformatf("source %0d: number %0d skipped before it was known to be sent", source, number));
    end else begin
      int waited = cycle - known_at[source][number];
      if (waited < timeout + 1) fail($sformatf("source %0d number %0d skipped %0d cycles after it became known", source, number, waited));
      if (check_timing_upper && waited > 2 * timeout + 8) begin
        fail($sformatf("source %0d number %0d skipped only %0d cycles after it became known", source, number, waited));
      end
      if (waited > skip_delay_max) skip_delay_max = waited;
      if (waited < skip_delay_min) skip_delay_min = waited;
    end
    fate[source][number] = (fate[source][number] == FLUSH_PENDING) ? FLUSHED : SKIPPED;
    skipped_at[source][number] = cycle;
    skip_scan[source] = number + 1;
    if (number >= base[source]) base[source] = number + 1;
    skips[source]++;
    freed[source]++;
  endtask

  // ===========================================================================
  // Cycle monitor
  // ===========================================================================
  logic [L-1:0] handshake_last = '0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  bit exact_flush = 1'b0;

  task automatic monitor();
    // A flush acts before the arrivals of its own cycle
    if (flushed_valid) begin
      int source = int'(flushed_src);
      int count = 0;
      for (int number = skip_scan[source]; number < next_send[source]; number++) begin
        if (fate_of(source, number) == STORED) begin
          fate[source][number] = FLUSH_PENDING;
          count++;
        end
      end
      if (exact_flush ? (int'(flushed_cells) != count) : (int'(flushed_cells) > count)) begin
        fail($sformatf("source %0d: flush dropped %0d cells, model holds %0d", source, flushed_cells, count));
      end
      flushed[source] += int'(flushed_cells);
    end

    // Outcome of the arrivals taken in the cycle before
    for (int lane = 0; lane < L; lane++) begin
      if (taken_last[lane].valid) begin
        check_arrival(taken_last[lane].source, taken_last[lane].number, taken_last[lane].up,
                      drop_valid[lane], drop_cause[lane*DROP_W+:DROP_W]);
        if (drop_valid[lane] && drop_src[lane*NODE_W+:NODE_W] != NODE_W'(taken_last[lane].source)) begin
          fail($sformatf("drop event on lane %0d names the wrong source", lane));
        end
      end else if (drop_valid[lane]) begin
        fail($sformatf("drop event on lane %0d without an arrival", lane));
      end
    end

    if (skip_valid) note_skip(int'(skip_src));

    // Every cell that leaves a window is reported once, and leaves on a lane
    for (int lane = 0; lane < L; lane++) begin
      if (free_valid[lane]) frees[int'(free_src[lane*NODE_W+:NODE_W])]++;
    end
    if (flushed_valid && exact_flush) begin
      if (int'(flushed_expected) != (flush_head[int'(flushed_src)] & (SEQ_MOD - 1))) begin
        fail($sformatf("source %0d: flush reports head %0d, model %0d", flushed_src, flushed_expected,
                       flush_head[int'(flushed_src)] & (SEQ_MOD - 1)));
      end
    end

    // Lanes, handshakes of the coming edge
    for (int lane = 0; lane < L; lane++) begin
      if (m_rx_valid[lane] && m_rx_ready[lane]) begin
        int source = int'(m_rx_src[lane*NODE_W+:NODE_W]);
        check_delivery(source, m_rx_eop[lane], m_rx_data[lane*DATA_W+:DATA_W]);
        freed[source]++;
      end
    end
    for (int lane = 0; lane < L; lane++) begin
      if (release_valid[lane] != handshake_last[lane]) fail($sformatf("release event on lane %0d does not follow the handshake", lane));
    end
    handshake_last = m_rx_valid & m_rx_ready;

    // Arrivals taken at the coming edge
    for (int lane = 0; lane < L; lane++) begin
      taken_last[lane].valid = arrival_valid[lane] && arrival_ready;
      taken_last[lane].up = rx_flow_up[presented[lane].source];
      taken_last[lane].source = presented[lane].source;
      taken_last[lane].number = presented[lane].number;
    end
    if (check_full_lanes) begin
      measured_cycles++;
      if (m_rx_valid == 2'b11 && m_rx_ready == 2'b11) both_lanes_cycles++;
      if (!arrival_ready) ready_low_cycles++;
      if (m_rx_valid[0]) lane0_cycles++;
    end
  endtask

  // ===========================================================================
  // Drivers
  // ===========================================================================
  task automatic drive_arrivals();
    for (int lane = 0; lane < L; lane++) begin
      if (taken_last[lane].valid) presented_valid[lane] = 1'b0;
    end
    // Hold what was not taken, fill the free lanes from the due cells
    for (int lane = 0; lane < L; lane++) begin
      if (!presented_valid[lane]) begin
        for (int index = 0; index < flight.size(); index++) begin
          if (flight[index].due <= cycle) begin
            presented[lane] = flight[index];
            presented_valid[lane] = 1'b1;
            flight.delete(index);
            break;
          end
        end
      end
    end
    for (int lane = 0; lane < L; lane++) begin
      arrival_valid[lane] <= presented_valid[lane];
      arrival_src[lane*NODE_W+:NODE_W] <= NODE_W'(presented[lane].source);
      arrival_seq[lane*SEQ_W+:SEQ_W] <= SEQ_W'(presented[lane].number);
      if (presented_valid[lane] && fate[presented[lane].source].exists(presented[lane].number)) begin
        arrival_data[lane*DATA_W+:DATA_W] <= payload[presented[lane].source][presented[lane].number];
        arrival_eop[lane] <= eop_of[presented[lane].source][presented[lane].number];
      end else begin
        arrival_data[lane*DATA_W+:DATA_W] <= DATA_W'($urandom);
        arrival_eop[lane] <= 1'b0;
      end
    end
  endtask

  task automatic drive_ready();
    logic [L-1:0] ready;
    bit stalled = (stall_start >= 0) && (cycle >= stall_start) && (cycle < stall_start + stall_cycles);
    ready[0] = !stalled && ($urandom_range(99) < ready_percent);
    ready[1] = ready[0] && ($urandom_range(99) < ready_percent);
    m_rx_ready <= ready;
  endtask

  task automatic drive_sources(bit sending);
    for (int source = 0; source < active_sources; source++) begin
      if (paced) begin
        // Two sources a cycle in turn, two cells per cycle in all. Each
        // source starts with its own number of cells so that the two of one
        // turn do not keep to one bank.
        if (sending && credit_left(source) && (cycle % 4 == source % 4)) send_new(source);
        if (sending && next_send[source] < source / 4) send_new(source);
      end else if (sending && credit_left(source) && $urandom_range(99) < send_percent) begin
        send_new(source);
      end
    end
  endtask

  // The reported sent count, as the credit scheduler passes it on
  int pending_sent_source = NONE;
  int pending_sent_count = 0;
  int pending_flush_source = NONE;

  task automatic drive_sent();
    sent_valid  <= 1'b0;
    flush_valid <= 1'b0;
    if (pending_flush_source != NONE) begin
      flush_valid <= 1'b1;
      flush_src   <= NODE_W'(pending_flush_source);
      pending_flush_source = NONE;
    end
    if (pending_sent_source != NONE) begin
      sent_valid <= 1'b1;
      sent_src   <= NODE_W'(pending_sent_source);
      sent_count <= SEQ_W'(pending_sent_count);
      make_known(pending_sent_source, pending_sent_count, cycle + 1);
      pending_sent_source = NONE;
    end else if (sent_period > 0 && cycle % sent_period == 0) begin
      int source = $urandom_range(active_sources - 1);
      if (!retired[source]) begin
        sent_valid <= 1'b1;
        sent_src   <= NODE_W'(source);
        sent_count <= SEQ_W'(next_send[source]);
        make_known(source, next_send[source], cycle + 1);
      end
    end
  endtask

  // One cycle of the testbench: checks on the values of this edge, then
  // drive for the next one
  task automatic step(bit sending);
    @(negedge clk);
    monitor();
    @(posedge clk);
    #1;
    drive_arrivals();
    drive_ready();
    drive_sources(sending);
    drive_sent();
  endtask

  // ===========================================================================
  // Directed sequences
  // ===========================================================================
  // Put a cell straight onto the arrival bus in a given cycle
  function automatic void inject(int source, int number, int delay);
    if (!fate[source].exists(number)) begin
      fate[source][number] = SENT;
      payload[source][number] = make_payload(source, number);
      eop_of[source][number] = 1'b0;
    end
    if (number >= next_send[source]) next_send[source] = number + 1;
    launch(source, number, delay);
  endfunction

  task automatic give_sent(int source, int count);
    pending_sent_source = source;
    pending_sent_count = count;
    step(1'b0);
  endtask

  task automatic flush(int source);
    pending_flush_source = source;
    step(1'b0);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step(1'b0);
  endtask

  // ===========================================================================
  // Drain and final checks
  // ===========================================================================
  task automatic drain();
    int waited = 0;
    bit done = 1'b0;
    check_full_lanes = 1'b0;
    stall_start = -1;
    ready_percent = 100;
    // Report every source's sent count so that every loss gets known
    for (int source = 0; source < NUM_NODES; source++) begin
      if (!retired[source] && next_send[source] != base[source]) give_sent(source, next_send[source]);
    end
    while (!done && waited < 4 * timeout + 20000) begin
      step(1'b0);
      waited++;
      done = (flight.size() == 0) && !presented_valid[0] && !presented_valid[1];
      for (int source = 0; source < NUM_NODES; source++) begin
        if (!retired[source] && last_out[source] + 1 < next_send[source]) begin
          int number = last_out[source] + 1;
          while (number < next_send[source] && (fate_of(source, number) == SKIPPED || fate_of(source, number) == FLUSHED)) number++;
          if (number < next_send[source]) done = 1'b0;
        end
      end
    end
    idle(20);
    if (!done) fail("traffic did not drain");
    for (int source = 0; source < NUM_NODES; source++) begin
      for (int number = 0; number < next_send[source]; number++) begin
        if (fate_of(source, number) == STORED && !retired[source]) fail($sformatf("source %0d number %0d stored but never delivered", source, number));
        if (fate_of(source, number) == SENT && !retired[source] && number >= base[source] && number < next_send[source]) begin
          // Every number that was sent and never arrived must have been skipped
          fail($sformatf("source %0d number %0d neither delivered nor skipped", source, number));
        end
      end
    end
    if (m_rx_valid != '0) fail("lanes still valid after the drain");
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic run_random();
    int start = cycle;
    while (cycle - start < run_cycles) step(1'b1);
  endtask

  // Two arrivals of one source in one bank, and of two sources in one bank,
  // until the stashes push back
  task automatic run_same_bank();
    for (int round = 0; round < 200; round++) begin
      int source = round % active_sources;
      int first = next_send[source];
      inject(source, first + 4, 0);
      inject(source, first, 0);
      inject(source, first + 1, 1);
      inject(source, first + 2, 1);
      inject(source, first + 3, 2);
      inject(source, first + 5, 2);
      inject(source, first + 6, 3);
      inject(source, first + 7, 3);
      step(1'b0);
    end
    idle(200);
  endtask

  // A repeated head in every cycle around its release
  task automatic run_head_collisions();
    for (int round = 0; round < 100; round++) begin
      int source = round % active_sources;
      int number = next_send[source];
      inject(source, number, 0);
      for (int copy = 1; copy < 8; copy++) inject(source, number, copy);
      step(1'b0);
      step(1'b0);
    end
    idle(100);
  endtask

  // A late head arrives around the cycle its skip is due
  task automatic run_skip_collisions();
    for (int round = 0; round < 60; round++) begin
      int source = round % active_sources;
      int number = next_send[source];
      inject(source, number + 1, 0);
      inject(source, number, timeout - 4 + (round % 12));
      idle(2);
    end
    idle(3 * timeout);
  endtask

  // Stored cells behind a gap, then a flush; the sender starts again at
  // expected with a new payload
  task automatic run_flush();
    exact_flush = 1'b1;
    for (int round = 0; round < 3 * active_sources; round++) begin
      int source = round % active_sources;
      int gap = next_send[source];
      int held = 1 + $urandom_range(WINDOW - 2);
      fate[source][gap] = SENT;
      payload[source][gap] = make_payload(source, gap);
      eop_of[source][gap] = 1'b0;
      next_send[source] = gap + 1;
      for (int index = 1; index <= held; index++) inject(source, gap + index, index % 3);
      idle(10);
      flush_head[source] = gap;
      flush(source);
      idle(4);
      for (int number = gap; number <= gap + held; number++) begin
        fate[source].delete(number);
        payload[source].delete(number);
        eop_of[source].delete(number);
        known_at[source].delete(number);
      end
      flushed[source] -= held;
      epoch[source]++;
      next_send[source] = gap;
      known_top[source] = gap;
      give_sent(source, gap);
      for (int index = 0; index < 4; index++) inject(source, gap + index, index);
      idle(12);
    end
  endtask

  // A flow restart leaves no old cell in the fabric, except on the bus
  function automatic void retire(int source);
    retired[source] = 1'b1;
    for (int index = flight.size() - 1; index >= 0; index--) begin
      if (flight[index].source == source) flight.delete(index);
    end
  endfunction

  // Flushes that meet arrivals and releases of their source
  task automatic run_flush_meetings();
    int start = cycle;
    while (cycle - start < run_cycles) begin
      step(1'b1);
      if ((cycle - start) % 300 == 150) begin
        int source = $urandom_range(active_sources - 1);
        if (!retired[source]) begin
          retire(source);
          flush(source);
        end
      end
    end
  endtask

  // Loss timing: one lost cell per source, sparse, each timed
  task automatic run_loss_timing();
    check_timing_upper = 1'b1;
    for (int round = 0; round < 4 * active_sources; round++) begin
      int source = round % active_sources;
      int lost = next_send[source];
      fate[source][lost] = SENT;
      payload[source][lost] = make_payload(source, lost);
      eop_of[source][lost] = 1'b0;
      next_send[source] = lost + 1;
      inject(source, lost + 1, 0);
      inject(source, lost + 2, $urandom_range(timeout / 2));
      idle(timeout / 4);
    end
    idle(3 * timeout);
  endtask

  // Losses of every source but the last, timed while the last is flushed in
  // every cycle. A flush holds back the skip of its own source only.
  task automatic run_skip_beside_flush();
    int other = active_sources - 1;
    check_timing_upper = 1'b1;
    retire(other);
    for (int source = 0; source < other; source++) begin
      int lost = next_send[source];
      fate[source][lost] = SENT;
      payload[source][lost] = make_payload(source, lost);
      eop_of[source][lost] = 1'b0;
      next_send[source] = lost + 1;
      inject(source, lost + 1, 0);
    end
    repeat (3 * timeout) flush(other);
    idle(3 * timeout);
  endtask

  // One loss followed by cells that arrive late but within the fabric delay:
  // only the lost cell may be skipped
  task automatic run_late_after_loss();
    for (int round = 0; round < 2 * active_sources; round++) begin
      int source = round % active_sources;
      int lost = next_send[source];
      fate[source][lost] = SENT;
      payload[source][lost] = make_payload(source, lost);
      eop_of[source][lost] = 1'b0;
      next_send[source] = lost + 1;
      inject(source, lost + 1, 0);
      inject(source, lost + 3, timeout / 2);
      inject(source, lost + 2, timeout + timeout / 2 - 10);
      idle(timeout / 2);
    end
    idle(3 * timeout);
    for (int source = 0; source < active_sources; source++) begin
      if (skips[source] != 2) fail($sformatf("source %0d: %0d skips, expected only the two lost cells", source, skips[source]));
    end
    if (drops_by_cause[`ICK_FAB_DROP_STALE] != 0) fail("late cells dropped as STALE");
  endtask

  // Numbers cross 2^16 inside the window
  task automatic run_wrap();
    active_sources = 2;
    send_percent = 100;
    delay_min = 1;
    delay_max = 6;
    while (next_send[0] < SEQ_MOD + 3 * WINDOW) step(1'b1);
    $display("source 0 sent %0d cells, %0d delivered", next_send[0], delivered[0]);
  endtask

  task automatic run_out_of_window();
    for (int round = 0; round < 20; round++) begin
      int source = round % active_sources;
      launch_raw(source, base[source] + 2 * WINDOW + 100 + round);
      launch_raw(source, base[source] - 1000 - round);
      idle(3);
    end
    idle(20);
    if (drops_by_cause[`ICK_FAB_DROP_WINDOW] != 20) fail($sformatf("%0d OUT_OF_WINDOW drops, expected 20", drops_by_cause[`ICK_FAB_DROP_WINDOW]));
  endtask

  function automatic void launch_raw(int source, int number);
    launch(source, number, 0);
  endfunction

  task automatic run_flow_down();
    int start = cycle;
    while (cycle - start < run_cycles) begin
      step(1'b1);
      if ((cycle - start) % 500 == 250) begin
        int source = $urandom_range(active_sources - 1);
        if (!retired[source]) begin
          retire(source);
          rx_flow_up[source] <= 1'b0;
          flush(source);
        end
      end
    end
  endtask

  // Reset in the middle of traffic: the model starts again from zero
  task automatic run_reset_mid();
    run_cycles = 1500;
    run_random();
    @(posedge clk);
    #1;
    rst_n <= 1'b0;
    m_rx_ready <= '0;
    arrival_valid <= '0;
    sent_valid <= 1'b0;
    flush_valid <= 1'b0;
    repeat (5) @(posedge clk);
    #1;
    flight.delete();
    for (int lane = 0; lane < L; lane++) begin
      presented_valid[lane] = 1'b0;
      taken_last[lane].valid = 1'b0;
    end
    handshake_last = '0;
    reset_model();
    if (m_rx_valid != '0 || arrival_ready) fail("outputs active in reset");
    rst_n <= 1'b1;
    run_random();
  endtask

  function automatic void reset_model();
    for (int source = 0; source < NUM_NODES; source++) begin
      fate[source].delete();
      payload[source].delete();
      eop_of[source].delete();
      known_at[source].delete();
      next_send[source] = 0;
      base[source] = 0;
      known_top[source] = 0;
      last_out[source] = -1;
      skip_scan[source] = 0;
      freed[source] = 0;
      delivered[source] = 0;
      skips[source] = 0;
      flushed[source] = 0;
      frees[source] = 0;
      retired[source] = 1'b0;
      epoch[source]++;
    end
  endfunction

  // ===========================================================================
  // Configuration and main
  // ===========================================================================
  task automatic configure();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    // About 1.6 cells per cycle in all, below what the lanes take
    send_percent = (160 / NUM_NODES < 100) ? 160 / NUM_NODES : 100;
    case (test_name)
      "smoke": begin
        active_sources = 2;
        run_cycles = 2000;
      end
      "random", "reset_mid": begin
        delay_min = 5;
        delay_max = 40;
        loss_permille = 10;
        repeat_permille = 10;
        ready_percent = 80;
        sent_period = 37;
        run_cycles = 6000;
      end
      "full_rate": begin
        active_sources = (NUM_NODES < 8) ? NUM_NODES : 8;
        paced = 1'b1;
        delay_min = 20;
        delay_max = 80;
        run_cycles = 6000;
      end
      "stalled_consumer": begin
        delay_min = 2;
        delay_max = 20;
        stall_start = 500;
        stall_cycles = 2000;
        run_cycles = 5000;
      end
      "flush_meetings", "flow_down": begin
        delay_min = 1;
        delay_max = 10;
        ready_percent = 90;
        run_cycles = 3000;
      end
      "wrap", "same_bank", "head_collisions", "skip_collisions", "flush", "loss_timing",
          "late_after_loss", "out_of_window", "skip_beside_flush": ;
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    void'($value$plusargs("TIMEOUT=%d", timeout));
    cfg_loss_timeout = TIME_W'(timeout);
  endtask

  initial begin
    configure();
    reset_model();
    for (int lane = 0; lane < L; lane++) begin
      presented_valid[lane] = 1'b0;
      taken_last[lane].valid = 1'b0;
    end
    repeat (4) @(posedge clk);
    #1;
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "smoke", "random", "stalled_consumer": run_random();
      "full_rate": begin
        // Warm up, then measure the lanes in steady state
        run_cycles = 1000;
        run_random();
        check_full_lanes = 1'b1;
        run_cycles = 5000;
        run_random();
        check_full_lanes = 1'b0;
      end
      "wrap": run_wrap();
      "same_bank": run_same_bank();
      "head_collisions": run_head_collisions();
      "skip_collisions": run_skip_collisions();
      "flush": run_flush();
      "flush_meetings": run_flush_meetings();
      "flow_down": run_flow_down();
      "loss_timing": run_loss_timing();
      "skip_beside_flush": run_skip_beside_flush();
      "late_after_loss": run_late_after_loss();
      "out_of_window": run_out_of_window();
      "reset_mid": run_reset_mid();
      default: ;
    endcase

    drain();

    for (int source = 0; source < NUM_NODES; source++) begin
      if (frees[source] != delivered[source]) begin
        fail($sformatf("source %0d: %0d frees reported, %0d cells delivered", source, frees[source], delivered[source]));
      end
    end

    // Every flushed cell was counted once and never delivered
    for (int source = 0; source < NUM_NODES; source++) begin
      automatic int pending = 0;
      automatic int number;
      if (fate[source].first(number)) begin
        do begin
          if (fate[source][number] == FLUSH_PENDING || fate[source][number] == FLUSHED) pending++;
        end while (fate[source].next(number));
      end
      if (pending != flushed[source]) begin
        fail($sformatf("source %0d: %0d flushed cells left, %0d counted by flushes", source, pending, flushed[source]));
      end
    end

    if (test_name == "full_rate") begin
      automatic real share = 100.0 * both_lanes_cycles / (measured_cycles > 0 ? measured_cycles : 1);
      $display("both lanes delivered on %0.2f%% of %0d cycles", share, measured_cycles);
      $display("lane 0 valid on %0d cycles, arrival_ready low on %0d, %0d cells in flight",
               lane0_cycles, ready_low_cycles, flight.size());
      // Below 256 the window does not cover the fabric delay
      if (WINDOW >= 256 && share < 99.0) fail($sformatf("both lanes busy on only %0.2f%% of cycles", share));
    end
    $display("drops: stale %0d, duplicate %0d, window %0d, flow down %0d",
             drops_by_cause[0], drops_by_cause[1], drops_by_cause[2], drops_by_cause[3]);
    if (skip_delay_max > 0) begin
      $display("skips %0d to %0d cycles after their number became known", skip_delay_min, skip_delay_max);
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #1;
    wait (cycle >= watchdog_cycles);
    $fatal(1, "watchdog: test ran past %0d cycles", watchdog_cycles);
  end

endmodule
