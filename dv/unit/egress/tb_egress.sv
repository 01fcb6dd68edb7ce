// =============================================================================
// tb_egress.sv : unit testbench for the egress scheduler
// =============================================================================
`include "ick_defs.vh"

module tb_egress;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int NUM_PORTS = 16;
  localparam int NUM_CLASSES = 8;
  localparam int NUM_CELLS = 32768;
  localparam int MAX_PKT_CELLS = 36;
  localparam int DESC_PER_POOL = NUM_CELLS / 2;
  localparam int NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int NUM_GROUPS = NUM_PORTS * NUM_CLASSES;
  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int CLASS_W = $clog2(NUM_CLASSES);
  localparam int QUEUE_W = PORT_W + CLASS_W;
  localparam int GROUP_W = QUEUE_W;
  localparam int CELL_W = $clog2(NUM_CELLS);
  localparam int LEN_W = $clog2(MAX_PKT_CELLS + 1);
  localparam int COPY_W = $clog2(NUM_PORTS + 1);
  localparam int LANES = `ICK_LANES;
  localparam int NUM_BANKS = `ICK_BANKS;
  localparam int BANK_W = `ICK_BANK_W;
  localparam int CREDIT_W = `ICK_CREDIT_W;
  localparam int LEVEL_W = `ICK_LEVEL_W;
  localparam int QUANTUM_W = `ICK_QUANTUM_W;
  localparam int NUM_LEVELS = 1 << LEVEL_W;
  localparam int MAX_PACKETS = 8192;
  localparam int RELEASE_LATENCY = `ICK_RELEASE_LATENCY;
  localparam int REFILL_CYCLES = 3;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic [           NUM_PORTS-1:0] s_credit = '0;
  logic [  NUM_QUEUES*LEVEL_W-1:0] cfg_level = '0;
  logic [NUM_QUEUES*QUANTUM_W-1:0] cfg_quantum = '0;
  logic [  NUM_PORTS*CREDIT_W-1:0] cfg_credit_limit = '0;
  logic [          NUM_QUEUES-1:0] q_ready = '0;
  wire  [               LANES-1:0] rm_valid;
  wire  [       LANES*QUEUE_W-1:0] rm_queue;
  logic [        LANES*CELL_W-1:0] rm_first_cell = '0;
  logic [         LANES*LEN_W-1:0] rm_length = '0;
  logic [        LANES*COPY_W-1:0] rm_copies = '0;
  logic [               LANES-1:0] rm_charge = '0;
  logic [       LANES*GROUP_W-1:0] rm_group = '0;
  wire  [           NUM_BANKS-1:0] lnk_rd_en;
  wire  [    NUM_BANKS*CELL_W-1:0] lnk_rd_addr;
  logic [    NUM_BANKS*CELL_W-1:0] lnk_rd_data = '0;
  wire  [               LANES-1:0] m_deq_valid;
  wire  [        LANES*PORT_W-1:0] m_deq_port;
  wire  [       LANES*CLASS_W-1:0] m_deq_class;
  wire  [        LANES*CELL_W-1:0] m_deq_cell;
  wire  [               LANES-1:0] m_deq_sop;
  wire  [               LANES-1:0] m_deq_eop;
  wire  [        LANES*COPY_W-1:0] deq_copies;
  wire  [               LANES-1:0] deq_charge;
  wire  [       LANES*GROUP_W-1:0] deq_group;
  wire  [           NUM_PORTS-1:0] err_credit_overflow;

  always #5 clk = ~clk;

  ick_egress #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_credit           (s_credit),
      .cfg_level          (cfg_level),
      .cfg_quantum        (cfg_quantum),
      .cfg_credit_limit   (cfg_credit_limit),
      .q_ready            (q_ready),
      .rm_valid           (rm_valid),
      .rm_queue           (rm_queue),
      .rm_first_cell      (rm_first_cell),
      .rm_length          (rm_length),
      .rm_copies          (rm_copies),
      .rm_charge          (rm_charge),
      .rm_group           (rm_group),
      .lnk_rd_en          (lnk_rd_en),
      .lnk_rd_addr        (lnk_rd_addr),
      .lnk_rd_data        (lnk_rd_data),
      .m_deq_valid        (m_deq_valid),
      .m_deq_port         (m_deq_port),
      .m_deq_class        (m_deq_class),
      .m_deq_cell         (m_deq_cell),
      .m_deq_sop          (m_deq_sop),
      .m_deq_eop          (m_deq_eop),
      .deq_copies         (deq_copies),
      .deq_charge         (deq_charge),
      .deq_group          (deq_group),
      .err_credit_overflow(err_credit_overflow)
  );

  // ===========================================================================
  // Test knobs
  // ===========================================================================
  string  test_name;
  int     run_cycles = 4000;
  int     active_ports = NUM_PORTS;
  int     multicast_percent = 0;
  int     length_max = 8;
  int     credit_percent = 100;
  int     credit_limit = 255;
  int     ready_delay_max = 3;
  int     refill_miss_percent = 25;
  int     level_mode = 0;
  int     quantum_min = 1;
  int     quantum_max = 16;
  int     backlog_depth = 0;
  int     arrival_percent = 30;
  bit     full_rate_check = 1'b0;
  int     warmup_cycles = 400;
  bit     share_check = 1'b0;
  int     share_quanta             [          $];
  bit     credit_directed = 1'b0;
  int     reset_at_a = -1;
  int     reset_at_b = -1;
  int     watchdog_cycles = 200000;
  int     errors = 0;
  int     debug_port = -1;

  // ===========================================================================
  // Model state
  // ===========================================================================
  int     cycle = 0;
  int     traffic_start = 0;
  bit     generating = 1'b0;
  bit     first_fill = 1'b1;
  int     queued_cells = 0;
  int     queued_cells_max = 3000;

  int     link_mem                 [  NUM_CELLS];
  bit     cell_live                [  NUM_CELLS];
  int     free_cells               [          $];
  int     release_cell             [          $];
  int     release_time             [          $];

  int     pkt_length               [MAX_PACKETS];
  int     pkt_copies               [MAX_PACKETS];
  int     pkt_charge               [MAX_PACKETS];
  int     pkt_group                [MAX_PACKETS];
  int     pkt_cell                 [MAX_PACKETS] [MAX_PKT_CELLS];
  int     pkt_departures           [MAX_PACKETS] [MAX_PKT_CELLS];
  int     pkt_done                 [MAX_PACKETS];
  int     free_ids                 [          $];

  int     queue_list               [ NUM_QUEUES] [            $];
  int     share_lengths            [ NUM_QUEUES] [            $];
  int     ready_at                 [ NUM_QUEUES];
  int     ready_since              [ NUM_QUEUES];
  bit     ready_now                [ NUM_QUEUES];

  int     expect_list              [  NUM_PORTS] [            $];
  int     expect_class             [  NUM_PORTS] [            $];
  int     expect_pos               [  NUM_PORTS];
  int     last_arrival             [  NUM_PORTS];

  int     credit_model             [  NUM_PORTS];
  bit     credit_prev              [  NUM_PORTS];
  bit     reset_prev = 1'b1;

  int     removed_cells            [ NUM_QUEUES];
  int     sent_cells               [ NUM_QUEUES];
  longint cells_sent = 0;
  longint packets_removed = 0;
  longint measure_cycles = 0;
  longint measure_both = 0;
  longint measure_cells = 0;
  longint overflow_pulses = 0;
  longint same_cell_pairs = 0;
  longint multicast_pairs = 0;

  int     low_class                [  NUM_PORTS];
  int     high_class               [  NUM_PORTS];
  int     first_removed_class      [  NUM_PORTS];
  int     first_sent_class         [  NUM_PORTS];

  function automatic int level_of(int queue);
    return int'(cfg_level[queue*LEVEL_W+:LEVEL_W]);
  endfunction

  function automatic int quantum_of(int queue);
    return int'(cfg_quantum[queue*QUANTUM_W+:QUANTUM_W]);
  endfunction

  function automatic int rand_range(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // ===========================================================================
  // Buffer model
  // ===========================================================================
  task automatic reset_model();
    free_cells.delete();
    release_cell.delete();
    release_time.delete();
    free_ids.delete();
    for (int pointer_value = 0; pointer_value < NUM_CELLS; pointer_value++) begin
      free_cells.push_back(pointer_value);
      cell_live[pointer_value] = 1'b0;
    end
    for (int id = 0; id < MAX_PACKETS; id++) free_ids.push_back(id);
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      queue_list[queue].delete();
      ready_at[queue]    = 0;
      ready_since[queue] = 0;
      ready_now[queue]   = 1'b0;
    end
    queued_cells = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      expect_list[port].delete();
      expect_class[port].delete();
      expect_pos[port]   = 0;
      last_arrival[port] = cycle + 1;
    end
  endtask

  function automatic int take_cell();
    int index = rand_range(0, free_cells.size() - 1);
    int pointer_value = free_cells[index];
    free_cells[index] = free_cells[free_cells.size()-1];
    void'(free_cells.pop_back());
    return pointer_value;
  endfunction

  // One packet for the given ports, every copy in one class
  task automatic make_packet(input int ports[$], input int class_index);
    int id;
    int length;
    length = rand_range(1, length_max);
    if (free_ids.size() == 0 || free_cells.size() < length) return;
    id = free_ids.pop_front();
    pkt_length[id] = length;
    pkt_copies[id] = ports.size();
    pkt_charge[id] = rand_range(0, 1);
    pkt_group[id] = rand_range(0, NUM_GROUPS - 1);
    pkt_done[id] = 0;
    for (int index = 0; index < length; index++) begin
      pkt_cell[id][index]            = take_cell();
      pkt_departures[id][index]      = 0;
      cell_live[pkt_cell[id][index]] = 1'b1;
    end
    for (int index = 0; index + 1 < length; index++) begin
      link_mem[pkt_cell[id][index]] = pkt_cell[id][index+1];
    end
    link_mem[pkt_cell[id][length-1]] = int'($urandom % NUM_CELLS);
    foreach (ports[index]) begin
      int queue = ports[index] * NUM_CLASSES + class_index;
      if (queue_list[queue].size() == 0 && ready_at[queue] < cycle + 2) begin
        ready_at[queue] = cycle + 2 + (first_fill ? 0 : rand_range(0, ready_delay_max));
      end
      queue_list[queue].push_back(id);
      share_lengths[queue].push_back(length);
      queued_cells += length;
    end
  endtask

  task automatic make_random_packet(input int class_index, input int first_port);
    int ports[$];
    ports.push_back(first_port);
    if (rand_range(1, 100) <= multicast_percent && active_ports > 1) begin
      int copies = rand_range(2, active_ports);
      for (int step = 1; ports.size() < copies && step < active_ports; step++) begin
        int port = (first_port + step) % active_ports;
        if (rand_range(0, 1) == 1 || active_ports - step <= copies - ports.size()) begin
          ports.push_back(port);
        end
      end
    end
    make_packet(ports, class_index);
  endtask

  task automatic generate_traffic();
    if (backlog_depth > 0) begin
      // Every backlogged queue turns ready in the same cycle at the start
      for (int fill = 0; fill < (first_fill ? backlog_depth : 1); fill++) begin
        for (int queue = 0; queue < active_ports * NUM_CLASSES; queue++) begin
          if (queue_list[queue].size() < backlog_depth) begin
            make_random_packet(queue % NUM_CLASSES, queue / NUM_CLASSES);
          end
        end
      end
      first_fill = 1'b0;
    end else if (queued_cells < queued_cells_max) begin
      for (int draw = 0; draw < 2; draw++) begin
        if (rand_range(1, 100) <= arrival_percent) begin
          make_random_packet(rand_range(0, NUM_CLASSES - 1), rand_range(0, active_ports - 1));
        end
      end
    end
  endtask

  // ===========================================================================
  // Scoreboard on one dequeue lane
  // ===========================================================================
  task automatic check_dequeue(input int lane);
    int port;
    int id;
    int pos;
    int pointer_value;
    int class_index;
    port = int'(m_deq_port[lane*PORT_W+:PORT_W]);
    pointer_value = int'(m_deq_cell[lane*CELL_W+:CELL_W]);
    if (expect_list[port].size() == 0) begin
      fail($sformatf("port %0d dequeued cell %0d with no copy removed", port, pointer_value));
      return;
    end
    id = expect_list[port][0];
    class_index = expect_class[port][0];
    pos = expect_pos[port];
    if (pointer_value != pkt_cell[id][pos]) begin
      fail($sformatf(
           "port %0d cell %0d of packet %0d: expected pointer %0d, seen %0d",
           port,
           pos,
           id,
           pkt_cell[id][pos],
           pointer_value
           ));
    end
    if (m_deq_sop[lane] != (pos == 0)) fail($sformatf("port %0d sop wrong at cell %0d", port, pos));
    if (m_deq_eop[lane] != (pos == pkt_length[id] - 1)) begin
      fail($sformatf("port %0d eop wrong at cell %0d of %0d", port, pos, pkt_length[id]));
    end
    if (int'(m_deq_class[lane*CLASS_W+:CLASS_W]) != class_index) begin
      fail($sformatf(
           "port %0d class %0d, expected %0d", port, m_deq_class[lane*CLASS_W+:CLASS_W], class_index
           ));
    end
    if (int'(deq_copies[lane*COPY_W+:COPY_W]) != pkt_copies[id] ||
        int'(deq_charge[lane]) != pkt_charge[id] ||
        int'(deq_group[lane*GROUP_W+:GROUP_W]) != pkt_group[id]) begin
      fail($sformatf("port %0d side information differs from the descriptor", port));
    end

    if (first_sent_class[port] < 0) first_sent_class[port] = class_index;
    sent_cells[port*NUM_CLASSES+class_index]++;
    queued_cells--;
    cells_sent++;
    pkt_departures[id][pos]++;
    if (pkt_departures[id][pos] == pkt_copies[id]) begin
      cell_live[pointer_value] = 1'b0;
      release_cell.push_back(pointer_value);
      release_time.push_back(cycle + RELEASE_LATENCY + 1);
    end
    if (pos == pkt_length[id] - 1) begin
      void'(expect_list[port].pop_front());
      void'(expect_class[port].pop_front());
      expect_pos[port] = 0;
      pkt_done[id]++;
      if (pkt_done[id] == pkt_copies[id]) free_ids.push_back(id);
    end else begin
      expect_pos[port] = pos + 1;
    end
  endtask

  // ===========================================================================
  // Queue manager side of one removal lane
  // ===========================================================================
  task automatic check_removal(input int lane);
    int queue;
    int port;
    int id;
    queue = int'(rm_queue[lane*QUEUE_W+:QUEUE_W]);
    port  = queue / NUM_CLASSES;
    if (!ready_now[queue] || queue_list[queue].size() == 0) begin
      fail($sformatf("removal from queue %0d that is not ready", queue));
      return;
    end

    // A higher level ready since the last descriptor must have been taken
    for (int other = port * NUM_CLASSES; other < (port + 1) * NUM_CLASSES; other++) begin
      if (ready_now[other] && level_of(
              other
          ) < level_of(
              queue
          ) && ready_since[other] <= last_arrival[port]) begin
        fail($sformatf(
             "port %0d took level %0d queue %0d while level %0d queue %0d was ready",
             port,
             level_of(
                 queue
             ),
             queue,
             level_of(
                 other
             ),
             other
             ));
      end
    end

    id = queue_list[queue].pop_front();
    if (port == debug_port)
      $display(
          "trace %0d: removal of class %0d, %0d cells", cycle, queue % NUM_CLASSES, pkt_length[id]
      );
    rm_first_cell[lane*CELL_W+:CELL_W] <= CELL_W'(pkt_cell[id][0]);
    rm_length[lane*LEN_W+:LEN_W]       <= LEN_W'(pkt_length[id]);
    rm_copies[lane*COPY_W+:COPY_W]     <= COPY_W'(pkt_copies[id]);
    rm_charge[lane]                    <= pkt_charge[id][0];
    rm_group[lane*GROUP_W+:GROUP_W]    <= GROUP_W'(pkt_group[id]);
    expect_list[port].push_back(id);
    expect_class[port].push_back(queue % NUM_CLASSES);
    last_arrival[port] = cycle + 1;
    if (first_removed_class[port] < 0) first_removed_class[port] = queue % NUM_CLASSES;

    // The queue manager keeps q_ready low for three cycles while it refills
    // the head. A head that is not yet cached adds a random delay.
    ready_now[queue] = 1'b0;
    ready_at[queue]  = cycle + REFILL_CYCLES + 1;
    if (rand_range(1, 100) <= refill_miss_percent) begin
      ready_at[queue] += rand_range(1, ready_delay_max);
    end
    removed_cells[queue] += pkt_length[id];
    packets_removed++;
  endtask

  // ===========================================================================
  // Clocked model
  // ===========================================================================
  task automatic step_model();
    bit rst_now = rst_n;

    if (!rst_now) begin
      reset_model();
      for (int port = 0; port < NUM_PORTS; port++) credit_model[port] = 0;
      q_ready <= '0;
    end else begin
      // Credit counters for the previous cycle, then the pulse it gave
      for (int port = 0; port < NUM_PORTS; port++) begin
        int sent = 0;
        int limit = int'(cfg_credit_limit[port*CREDIT_W+:CREDIT_W]);
        bit overflow = 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (m_deq_valid[lane] && int'(m_deq_port[lane*PORT_W+:PORT_W]) == port) sent++;
        end
        if (reset_prev) begin
          credit_model[port] = 0;
        end else begin
          int sum;
          if (sent > 0 && credit_model[port] < 1) begin
            fail($sformatf("port %0d overdrew its credits", port));
          end
          sum = credit_model[port] + int'(credit_prev[port]) - sent;
          if (sum > limit) begin
            credit_model[port] = limit;
            overflow = 1'b1;
          end else begin
            credit_model[port] = sum;
          end
        end
        if (err_credit_overflow[port] != overflow) begin
          fail(
              $sformatf(
              "port %0d overflow pulse %0b, expected %0b", port, err_credit_overflow[port], overflow
              ));
        end
        if (overflow) overflow_pulses++;
      end

      // Dequeue lanes
      if (m_deq_valid == 2'b11) begin
        int cell_zero = int'(m_deq_cell[0+:CELL_W]);
        int cell_one = int'(m_deq_cell[CELL_W+:CELL_W]);
        if (deq_copies[0+:COPY_W] > 1 && deq_copies[COPY_W+:COPY_W] > 1) begin
          multicast_pairs++;
          if (cell_zero == cell_one) same_cell_pairs++;
          else if (cell_zero % NUM_BANKS == cell_one % NUM_BANKS) begin
            fail("two multicast cells of one bank dequeued in one cycle");
          end
        end
        if (m_deq_port[0+:PORT_W] == m_deq_port[PORT_W+:PORT_W]) fail("one port on both lanes");
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (m_deq_valid[lane]) check_dequeue(lane);
      end
      if (generating && cycle >= traffic_start + warmup_cycles) begin
        measure_cycles++;
        measure_cells += $countones(m_deq_valid);
        if (m_deq_valid == 2'b11) measure_both++;
      end

      // Removals of this cycle
      if (rm_valid == 2'b11 && rm_queue[0+:QUEUE_W] == rm_queue[QUEUE_W+:QUEUE_W]) begin
        fail("both removal lanes name one queue");
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (rm_valid[lane]) check_removal(lane);
      end

      // Link memory, one read per bank
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (lnk_rd_en[bank]) begin
          int pointer_value = int'(lnk_rd_addr[bank*CELL_W+:CELL_W]);
          if (pointer_value % NUM_BANKS != bank)
            fail($sformatf("bank %0d read cell %0d", bank, pointer_value));
          if (!cell_live[pointer_value])
            fail($sformatf("link read of released cell %0d", pointer_value));
          lnk_rd_data[bank*CELL_W+:CELL_W] <= CELL_W'(link_mem[pointer_value]);
        end
      end

      // Released cells return to the free list
      while (release_time.size() > 0 && release_time[0] <= cycle) begin
        free_cells.push_back(release_cell.pop_front());
        void'(release_time.pop_front());
      end

      if (generating) generate_traffic();

      // Queue readiness for the next cycle
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        bit next_ready = (queue_list[queue].size() > 0) && (cycle + 1 >= ready_at[queue]);
        if (next_ready && !ready_now[queue]) ready_since[queue] = cycle + 1;
        ready_now[queue] = next_ready;
        q_ready[queue] <= next_ready;
      end
    end

    // Credit returns for the next cycle
    for (int port = 0; port < NUM_PORTS; port++) begin
      credit_prev[port] = s_credit[port];
    end
    reset_prev = !rst_now;
    for (int port = 0; port < NUM_PORTS; port++) begin
      s_credit[port] <= (rand_range(1, 100) <= credit_percent);
    end
    cycle++;
  endtask

  always @(posedge clk) step_model();

  // ===========================================================================
  // DWRR shares against the section 10.2 rules on the same packets
  // ===========================================================================
  task automatic check_shares();
    for (int port = 0; port < active_ports; port++) begin
      int deficit[NUM_CLASSES];
      int pointer[NUM_LEVELS];
      int taken[NUM_CLASSES];
      int model_cells[NUM_CLASSES];
      int dut_total = 0;
      int model_total = 0;
      int top = NUM_LEVELS;
      for (int index = 0; index < NUM_CLASSES; index++) begin
        deficit[index] = 0;
        taken[index] = 0;
        model_cells[index] = 0;
        dut_total += removed_cells[port*NUM_CLASSES+index];
        if (level_of(port * NUM_CLASSES + index) < top) top = level_of(port * NUM_CLASSES + index);
      end
      for (int index = 0; index < NUM_LEVELS; index++) pointer[index] = 0;
      // Every queue of the top level stays backlogged, so it is always ready.
      // Where the model runs past the packets made for a queue, the unit
      // under-served it and the model goes on with fresh random lengths.
      while (model_total < dut_total) begin
        int pick = -1;
        for (int step = 0; step < NUM_CLASSES && pick < 0; step++) begin
          int index = (pointer[top] + step) % NUM_CLASSES;
          int queue = port * NUM_CLASSES + index;
          if (level_of(queue) == top && deficit[index] > 0) pick = index;
        end
        if (pick < 0) begin
          for (int index = 0; index < NUM_CLASSES; index++) begin
            int queue = port * NUM_CLASSES + index;
            if (level_of(queue) == top) deficit[index] += quantum_of(queue);
          end
        end else begin
          int queue = port * NUM_CLASSES + pick;
          int length;
          if (taken[pick] >= share_lengths[queue].size()) begin
            share_lengths[queue].push_back(rand_range(1, length_max));
          end
          length = share_lengths[queue][taken[pick]];
          taken[pick]++;
          if (port == debug_port) $display("trace: model picks class %0d, %0d cells", pick, length);
          deficit[pick] -= length;
          model_cells[pick] += length;
          model_total += length;
          pointer[top] = (deficit[pick] > 0) ? pick : (pick + 1) % NUM_CLASSES;
        end
      end

      // The cut at the end leaves at most one packet and one quantum of slack
      for (int index = 0; index < NUM_CLASSES; index++) begin
        int queue = port * NUM_CLASSES + index;
        int delta = removed_cells[queue] - model_cells[index];
        int bound = length_max + quantum_of(queue);
        int level = level_of(queue);
        if (delta < 0) delta = -delta;
        if (port == 0) begin
          $display(
              "share port %0d class %0d level %0d quantum %0d: %0d cells, model %0d (%0.3f of %0d)",
              port, index, level, quantum_of(queue), removed_cells[queue], model_cells[index],
              1.0 * removed_cells[queue] / (dut_total > 0 ? dut_total : 1), dut_total);
        end
        if (level != top && removed_cells[queue] != 0) begin
          fail($sformatf(
               "queue %0d at level %0d took %0d cells while level %0d was backlogged",
               queue,
               level,
               removed_cells[queue],
               top
               ));
        end
        if (delta > bound) begin
          fail($sformatf(
               "queue %0d took %0d cells, model %0d, bound %0d",
               queue,
               removed_cells[queue],
               model_cells[index],
               bound
               ));
        end
      end
    end
  endtask

  // ===========================================================================
  // Configuration per test
  // ===========================================================================
  task automatic configure();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("DEBUG_PORT=%d", debug_port));
    case (test_name)
      "smoke": begin
        active_ports = 4;
        length_max = 4;
        credit_percent = 50;
        credit_limit = 32;
        level_mode = 2;
        quantum_max = 8;
        arrival_percent = 40;
        run_cycles = 3000;
      end
      "random_mixed": begin
        multicast_percent = 25;
        length_max = MAX_PKT_CELLS;
        credit_percent = 60;
        credit_limit = 64;
        level_mode = 2;
        ready_delay_max = 6;
        arrival_percent = 12;
        run_cycles = 8000;
      end
      "full_rate": begin
        refill_miss_percent = 0;
        backlog_depth = 3;
        length_max = 8;
        credit_percent = 100;
        level_mode = 0;
        quantum_min = 4;
        quantum_max = 16;
        full_rate_check = 1'b1;
        run_cycles = 4000;
      end
      "full_rate_short": begin
        refill_miss_percent = 0;
        backlog_depth = 3;
        length_max = 1;
        credit_percent = 100;
        level_mode = 2;
        full_rate_check = 1'b1;
        run_cycles = 4000;
      end
      "full_rate_multicast": begin
        refill_miss_percent = 0;
        backlog_depth = 2;
        multicast_percent = 30;
        length_max = 8;
        credit_percent = 100;
        level_mode = 2;
        full_rate_check = 1'b1;
        run_cycles = 4000;
      end
      "few_ports": begin
        refill_miss_percent = 0;
        active_ports = 2;
        backlog_depth = 3;
        length_max = MAX_PKT_CELLS;
        credit_percent = 100;
        level_mode = 2;
        run_cycles = 3000;
      end
      "dwrr_share": begin
        backlog_depth = 4;
        length_max = 12;
        credit_percent = 100;
        level_mode = 0;
        quantum_min = 1;
        quantum_max = 40;
        refill_miss_percent = 0;
        share_check = 1'b1;
        run_cycles = 20000;
      end
      "dwrr_48_16": begin
        active_ports = 1;
        backlog_depth = 4;
        length_max = 4;
        credit_percent = 100;
        level_mode = 3;
        share_quanta = '{48, 16};
        refill_miss_percent = 0;
        share_check = 1'b1;
        run_cycles = 20000;
      end
      "dwrr_36_12_12": begin
        active_ports = 3;
        backlog_depth = 4;
        length_max = MAX_PKT_CELLS;
        credit_percent = 100;
        level_mode = 3;
        share_quanta = '{36, 12, 12};
        refill_miss_percent = 0;
        share_check = 1'b1;
        run_cycles = 20000;
      end
      "credit_priority": begin
        length_max = 6;
        credit_percent = 0;
        credit_limit = 8;
        level_mode = 4;
        credit_directed = 1'b1;
      end
      "strict_priority": begin
        length_max = 10;
        credit_percent = 40;
        credit_limit = 16;
        level_mode = 1;
        ready_delay_max = 5;
        arrival_percent = 25;
        run_cycles = 8000;
      end
      "credit_overflow": begin
        active_ports = 8;
        length_max = 6;
        credit_percent = 70;
        credit_limit = 3;
        level_mode = 2;
        arrival_percent = 20;
        run_cycles = 5000;
      end
      "multicast_bank": begin
        multicast_percent = 80;
        length_max = 6;
        credit_percent = 100;
        level_mode = 2;
        arrival_percent = 30;
        run_cycles = 6000;
      end
      "reset_mid": begin
        multicast_percent = 20;
        length_max = 12;
        credit_percent = 70;
        credit_limit = 20;
        level_mode = 2;
        arrival_percent = 25;
        run_cycles = 6000;
        reset_at_a = 1500;
        reset_at_b = 3700;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    // Directed tests: one higher and one lower level class per port
    for (int port = 0; port < NUM_PORTS; port++) begin
      low_class[port]  = rand_range(0, NUM_CLASSES - 1);
      high_class[port] = (low_class[port] + rand_range(1, NUM_CLASSES - 1)) % NUM_CLASSES;
    end

    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      int level;
      int quantum = rand_range(quantum_min, quantum_max);
      int class_index = queue % NUM_CLASSES;
      int port = queue / NUM_CLASSES;
      case (level_mode)
        0: level = 0;
        1: level = NUM_CLASSES - 1 - class_index;
        3: begin
          level = (class_index < share_quanta.size()) ? 1 : 2;
          if (class_index < share_quanta.size()) quantum = share_quanta[class_index];
        end
        4: begin
          if (class_index == high_class[port]) level = 1;
          else if (class_index == low_class[port]) level = 2;
          else level = 3;
        end
        default: level = rand_range(0, 3);
      endcase
      cfg_level[queue*LEVEL_W+:LEVEL_W]       = LEVEL_W'(level);
      cfg_quantum[queue*QUANTUM_W+:QUANTUM_W] = QUANTUM_W'(quantum);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      cfg_credit_limit[port*CREDIT_W+:CREDIT_W] = CREDIT_W'(credit_limit);
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  task automatic pulse_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Credit before a pick
  // ---------------------------------------------------------------------------
  // Every port holds no credit while a lower level packet turns ready and a
  // higher level backlog arrives after it. Once credits return, the first
  // packet removed and sent on every port must be of the higher level.
  task automatic run_credit_priority();
    int ports[$];
    for (int port = 0; port < NUM_PORTS; port++) begin
      ports = '{port};
      make_packet(ports, low_class[port]);
    end
    repeat (50) @(posedge clk);
    for (int port = 0; port < NUM_PORTS; port++) begin
      ports = '{port};
      repeat (3) make_packet(ports, high_class[port]);
    end
    repeat (100) @(posedge clk);
    if (packets_removed != 0)
      fail($sformatf("%0d packets removed with no credit", packets_removed));

    credit_percent = 100;
    repeat (200) @(posedge clk);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (first_removed_class[port] != high_class[port] ||
          first_sent_class[port] != high_class[port]) begin
        fail($sformatf(
             "port %0d first removed class %0d and sent class %0d, expected level 1 class %0d",
             port,
             first_removed_class[port],
             first_sent_class[port],
             high_class[port]
             ));
      end
    end
  endtask

  bit drained;

  initial begin
    configure();
    $display("test %s", test_name);
    reset_model();
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      removed_cells[queue] = 0;
      sent_cells[queue]    = 0;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      first_removed_class[port] = -1;
      first_sent_class[port]    = -1;
    end
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    traffic_start = cycle;

    if (credit_directed) begin
      run_credit_priority();
    end else begin
      generating = 1'b1;
      for (int step = 0; step < run_cycles; step++) begin
        if (step == reset_at_a || step == reset_at_b) begin
          pulse_reset(5);
          traffic_start = cycle;
        end else begin
          @(posedge clk);
        end
      end
      generating = 1'b0;
    end

    if (share_check) check_shares();
    $display("both dequeue lanes busy on %0d of %0d measured cycles (%0.2f%%)", measure_both,
             measure_cycles, 100.0 * measure_both / (measure_cycles > 0 ? measure_cycles : 1));
    $display("%0.3f cells per cycle over %0d active ports",
             1.0 * measure_cells / (measure_cycles > 0 ? measure_cycles : 1), active_ports);
    if (full_rate_check) begin
      if (measure_cycles == 0 || measure_both != measure_cycles) begin
        fail("dequeue lanes idle while every port was backlogged");
      end
    end

    // Drain with credits on every cycle
    credit_percent = 100;
    drained = 1'b0;
    for (int step = 0; step < 20000 && !drained; step++) begin
      @(posedge clk);
      drained = 1'b1;
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (queue_list[queue].size() != 0) drained = 1'b0;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (expect_list[port].size() != 0) drained = 1'b0;
      end
    end
    if (!drained) fail("traffic did not drain");
    repeat (20) @(posedge clk);
    if (m_deq_valid != '0 || rm_valid != '0) fail("dequeue activity after the drain");

    $display(
        "cells sent %0d, packets removed %0d, overflow pulses %0d, multicast pairs %0d (%0d of one cell)",
        cells_sent, packets_removed, overflow_pulses, multicast_pairs, same_cell_pairs);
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
