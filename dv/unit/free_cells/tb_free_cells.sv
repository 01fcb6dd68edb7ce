// =============================================================================
// tb_free_cells.sv : unit testbench for the free-cell manager
// =============================================================================
`include "ick_defs.vh"

module tb_free_cells #(
    parameter int NUM_CELLS     = 64,
    parameter int MAX_PKT_CELLS = 36
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int NUM_PORTS = 16;
  localparam int NUM_CLASSES = 8;
  localparam int LANES = `ICK_LANES;
  localparam int BANKS = `ICK_BANKS;
  localparam int CELL_W = $clog2(NUM_CELLS);
  localparam int COUNT_W = CELL_W + 1;
  localparam int LEN_W = $clog2(MAX_PKT_CELLS + 1);
  localparam int CLASS_W = $clog2(NUM_CLASSES);
  localparam int GROUP_W = $clog2(NUM_PORTS) + CLASS_W;
  localparam int COPY_W = $clog2(NUM_PORTS + 1);
  localparam int TAG_W = `ICK_TAG_W;
  localparam int SEQ_W = `ICK_SEQ_W;
  localparam int REC_DEPTH = 16;
  localparam int INIT_LIMIT = NUM_CELLS / 2 + 64;
  localparam int CELL_SLOT_W = 16;

  localparam int FREE = 0;
  localparam int GRANTED = 1;
  localparam int STORED = 2;

  typedef struct packed {
    logic [TAG_W-1:0]           tag;
    logic [LEN_W-1:0]           length;
    logic [NUM_PORTS-1:0]       dest;
    logic [CLASS_W-1:0]         cls;
    logic [NUM_PORTS*SEQ_W-1:0] seq;
    logic                       charge;
    logic [GROUP_W-1:0]         group;
    logic [COPY_W-1:0]          copies;
    logic [31:0]                sent;
  } record_t;

  typedef struct packed {
    record_t                              rec;
    logic [MAX_PKT_CELLS*CELL_SLOT_W-1:0] cells;
  } packet_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  logic                             init_done;
  logic [                LANES-1:0] rec_valid = '0;
  logic [          LANES*TAG_W-1:0] rec_tag = '0;
  logic [          LANES*LEN_W-1:0] rec_length = '0;
  logic [      LANES*NUM_PORTS-1:0] rec_dest = '0;
  logic [        LANES*CLASS_W-1:0] rec_class = '0;
  logic [LANES*NUM_PORTS*SEQ_W-1:0] rec_seq = '0;
  logic [                LANES-1:0] rec_charge = '0;
  logic [        LANES*GROUP_W-1:0] rec_group = '0;
  logic [         LANES*COPY_W-1:0] rec_copies = '0;
  logic [                LANES-1:0] rec_credit;
  logic [                LANES-1:0] m_grant_valid;
  logic [                LANES-1:0] m_grant_ready = '0;
  logic [          LANES*TAG_W-1:0] m_grant_tag;
  logic [         LANES*CELL_W-1:0] m_grant_cell;
  logic [                LANES-1:0] m_grant_first;
  logic [                LANES-1:0] m_grant_last;
  logic [                LANES-1:0] lnk_wr_valid;
  logic [         LANES*CELL_W-1:0] lnk_wr_addr;
  logic [         LANES*CELL_W-1:0] lnk_wr_data;
  logic [                LANES-1:0] cmp_valid;
  logic [                LANES-1:0] cmp_ready = '0;
  logic [         LANES*CELL_W-1:0] cmp_first_cell;
  logic [          LANES*LEN_W-1:0] cmp_length;
  logic [      LANES*NUM_PORTS-1:0] cmp_dest;
  logic [        LANES*CLASS_W-1:0] cmp_class;
  logic [LANES*NUM_PORTS*SEQ_W-1:0] cmp_seq;
  logic [                LANES-1:0] cmp_charge;
  logic [        LANES*GROUP_W-1:0] cmp_group;
  logic [         LANES*COPY_W-1:0] cmp_copies;
  logic [                LANES-1:0] rel_valid = '0;
  logic [                LANES-1:0] rel_last = '0;
  logic [         LANES*CELL_W-1:0] rel_cell = '0;
  logic [              COUNT_W-1:0] obs_free_cells;

  always #1 clk = !clk;

  ick_free_cells #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(NUM_CELLS / 2)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .rec_valid     (rec_valid),
      .rec_tag       (rec_tag),
      .rec_length    (rec_length),
      .rec_dest      (rec_dest),
      .rec_class     (rec_class),
      .rec_seq       (rec_seq),
      .rec_charge    (rec_charge),
      .rec_group     (rec_group),
      .rec_copies    (rec_copies),
      .rec_credit    (rec_credit),
      .m_grant_valid (m_grant_valid),
      .m_grant_ready (m_grant_ready),
      .m_grant_tag   (m_grant_tag),
      .m_grant_cell  (m_grant_cell),
      .m_grant_first (m_grant_first),
      .m_grant_last  (m_grant_last),
      .lnk_wr_valid  (lnk_wr_valid),
      .lnk_wr_addr   (lnk_wr_addr),
      .lnk_wr_data   (lnk_wr_data),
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
      .rel_valid     (rel_valid),
      .rel_last      (rel_last),
      .rel_cell      (rel_cell),
      .obs_free_cells(obs_free_cells)
  );

  // ---------------------------------------------------------------------------
  // Test knobs
  // ---------------------------------------------------------------------------
  string                   test_name;
  int                      errors = 0;
  int unsigned             cycle = 0;
  int unsigned             cycle_limit = 200000;
  int                      run_cycles = 0;
  bit                      send_enable = 0;
  int                      send_pct = 50;
  int                      min_len = 1;
  int                      max_len = 8;
  int                      ready_pct = 70;
  int                      cmp_pct = 70;
  int                      release_pct = 50;
  int                      same_bank_pct = 30;
  int                      noise_pct = 5;
  bit                      oversubscribe = 0;
  bit                      check_gaps = 0;
  logic        [BANKS-1:0] release_banks = '1;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  int                      cell_state           [NUM_CELLS];
  int                      link_next            [NUM_CELLS];
  int                      referenced = 0;
  int                      pending_cells = 0;
  int                      credits              [    LANES];
  record_t                 sent_q               [    LANES] [$];
  packet_t                 cmp_q                [    LANES] [$];
  int                      link_q               [    LANES] [$];
  int                      pool                 [        $];
  packet_t                 building             [    LANES];
  int                      built                [    LANES];
  int                      tag_count            [    LANES];
  int unsigned             reset_edge = 0;
  bit                      prev_reset = 0;
  bit                      release_once = 0;
  int                      grants_total         [    LANES];
  int                      last_grant_lane = -1;
  int                      alternations = 0;
  int                      repeats = 0;
  int                      same_bank_pairs = 0;
  int                      link_pairs = 0;

  function automatic int cell_of(input logic [LANES*CELL_W-1:0] bus, input int lane);
    return int'(bus[lane*CELL_W+:CELL_W]);
  endfunction

  function automatic int bank_of(input int cell_id);
    return cell_id % BANKS;
  endfunction

  function automatic bit chance(input int pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  task automatic model_reset();
    for (int c = 0; c < NUM_CELLS; c++) begin
      cell_state[c] = FREE;
      link_next[c]  = -1;
    end
    referenced = 0;
    pending_cells = 0;
    pool.delete();
    for (int lane = 0; lane < LANES; lane++) begin
      credits[lane] = REC_DEPTH;
      sent_q[lane].delete();
      cmp_q[lane].delete();
      link_q[lane].delete();
      built[lane] = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Monitor: checks against the model once per cycle
  // ---------------------------------------------------------------------------
  task automatic monitor();
    if (!rst_n) begin
      if (prev_reset && init_done !== 1'b0) fail("init_done high in reset");
      if (prev_reset && m_grant_valid !== '0) fail("grant valid in reset");
      model_reset();
      prev_reset = 1;
      reset_edge = cycle;
      return;
    end
    prev_reset = 0;

    // Initialization bound
    if (init_done !== 1'b1 && cycle - reset_edge > INIT_LIMIT) begin
      fail($sformatf("init_done still low %0d cycles after reset", cycle - reset_edge));
    end

    // Free count: every pointer not referenced counts as free
    if (obs_free_cells !== COUNT_W'(NUM_CELLS - referenced)) begin
      fail($sformatf("obs_free_cells %0d, expected %0d", obs_free_cells, NUM_CELLS - referenced));
    end

    // Offered pointers
    for (int lane = 0; lane < LANES; lane++) begin
      if (m_grant_valid[lane] && cell_state[cell_of(m_grant_cell, lane)] != FREE) begin
        fail($sformatf(
             "lane %0d offers cell %0d, which is referenced", lane, cell_of(m_grant_cell, lane)));
      end
    end
    if (&m_grant_valid && cell_of(m_grant_cell, 0) == cell_of(m_grant_cell, 1)) begin
      fail("both lanes offer one cell");
    end

    // Link writes
    if (&lnk_wr_valid && bank_of(cell_of(lnk_wr_addr, 0)) == bank_of(cell_of(lnk_wr_addr, 1))) begin
      fail($sformatf("link writes share bank %0d", bank_of(cell_of(lnk_wr_addr, 0))));
    end
    if (&lnk_wr_valid) link_pairs++;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lnk_wr_valid[lane]) begin
        if (link_q[lane].size() < 2) begin
          fail($sformatf("lane %0d unexpected link write", lane));
        end else begin
          int addr = link_q[lane].pop_front();
          int data = link_q[lane].pop_front();
          if (cell_of(lnk_wr_addr, lane) != addr || cell_of(lnk_wr_data, lane) != data) begin
            fail($sformatf(
                 "lane %0d link write %0d->%0d, expected %0d->%0d",
                 lane,
                 cell_of(
                     lnk_wr_addr, lane
                 ),
                 cell_of(
                     lnk_wr_data, lane
                 ),
                 addr,
                 data
                 ));
          end
          link_next[cell_of(lnk_wr_addr, lane)] = cell_of(lnk_wr_data, lane);
        end
      end
    end

    // Grant handshakes
    for (int lane = 0; lane < LANES; lane++) begin
      if (m_grant_valid[lane] && m_grant_ready[lane]) grant_taken(lane);
    end

    // Completions
    for (int lane = 0; lane < LANES; lane++) begin
      if (cmp_valid[lane] && cmp_ready[lane]) completion_taken(lane);
    end

    // Releases
    if (&(rel_valid & rel_last) && bank_of(
            cell_of(rel_cell, 0)
        ) == bank_of(
            cell_of(rel_cell, 1)
        )) begin
      same_bank_pairs++;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (rel_valid[lane] && rel_last[lane]) begin
        int cell_id = cell_of(rel_cell, lane);
        if (cell_state[cell_id] != STORED)
          fail($sformatf("released cell %0d is not stored", cell_id));
        cell_state[cell_id] = FREE;
        referenced--;
      end
      if (rec_credit[lane]) credits[lane]++;
      if (credits[lane] > REC_DEPTH) fail($sformatf("lane %0d credit above %0d", lane, REC_DEPTH));
    end

    // Gaps with a backlog, pointers and open outputs
    if (check_gaps) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic backlog = (built[lane] != 0) ||
            (sent_q[lane].size() != 0 && sent_q[lane][0].sent + 1 <= cycle);
        if (backlog && !m_grant_valid[lane]) fail($sformatf("lane %0d grant gap", lane));
      end
    end
  endtask

  task automatic grant_taken(input int lane);
    int cell_id = cell_of(m_grant_cell, lane);
    record_t rec;
    if ($isunknown(m_grant_cell[lane*CELL_W+:CELL_W])) begin
      fail($sformatf("lane %0d grants an unknown cell", lane));
      return;
    end
    if (sent_q[lane].size() == 0) begin
      fail($sformatf("lane %0d grant without a record", lane));
      return;
    end
    rec = sent_q[lane][0];
    if (m_grant_first[lane] != (built[lane] == 0)) begin
      fail($sformatf(
           "lane %0d first mark %0b at cell %0d of the packet",
           lane,
           m_grant_first[lane],
           built[lane]
           ));
    end
    if (m_grant_last[lane] != (built[lane] + 1 == int'(rec.length))) begin
      fail($sformatf(
           "lane %0d last mark %0b at cell %0d of %0d",
           lane,
           m_grant_last[lane],
           built[lane],
           rec.length
           ));
    end
    if (m_grant_tag[lane*TAG_W+:TAG_W] != rec.tag) begin
      fail($sformatf("lane %0d tag %h, expected %h", lane, m_grant_tag[lane*TAG_W+:TAG_W], rec.tag
           ));
    end
    if (cell_state[cell_id] != FREE) fail($sformatf("cell %0d granted while referenced", cell_id));
    cell_state[cell_id] = GRANTED;
    referenced++;
    pending_cells--;
    grants_total[lane]++;
    if (last_grant_lane == lane) repeats++;
    else if (last_grant_lane >= 0) alternations++;
    last_grant_lane = lane;
    if (built[lane] == 0) building[lane].rec = rec;
    else begin
      link_q[lane].push_back(int'(building[lane].cells[(built[lane]-1)*CELL_SLOT_W+:CELL_SLOT_W]));
      link_q[lane].push_back(cell_id);
    end
    building[lane].cells[built[lane]*CELL_SLOT_W+:CELL_SLOT_W] = CELL_SLOT_W'(cell_id);
    built[lane]++;
    if (built[lane] == int'(rec.length)) begin
      cmp_q[lane].push_back(building[lane]);
      void'(sent_q[lane].pop_front());
      built[lane] = 0;
    end
  endtask

  task automatic completion_taken(input int lane);
    packet_t pkt;
    record_t rec;
    int cell_id;
    if (cmp_q[lane].size() == 0) begin
      fail($sformatf("lane %0d completion without a packet", lane));
      return;
    end
    pkt = cmp_q[lane].pop_front();
    rec = pkt.rec;
    if (cell_of(
            cmp_first_cell, lane
        ) != int'(pkt.cells[0+:CELL_SLOT_W]) || cmp_length[lane*LEN_W+:LEN_W] != rec.length ||
            cmp_dest[lane*NUM_PORTS+:NUM_PORTS] != rec.dest || cmp_class[lane*CLASS_W+:CLASS_W] !=
            rec.cls || cmp_seq[lane*NUM_PORTS*SEQ_W+:NUM_PORTS*SEQ_W] != rec.seq ||
            cmp_charge[lane] != rec.charge || cmp_group[lane*GROUP_W+:GROUP_W] != rec.group ||
            cmp_copies[lane*COPY_W+:COPY_W] != rec.copies) begin
      fail($sformatf("lane %0d completion of tag %h differs from its record", lane, rec.tag));
    end

    // Walk the chain through the link memory
    cell_id = int'(pkt.cells[0+:CELL_SLOT_W]);
    for (int k = 1; k < int'(rec.length); k++) begin
      int expected = int'(pkt.cells[k*CELL_SLOT_W+:CELL_SLOT_W]);
      if (link_next[cell_id] != expected) begin
        fail($sformatf(
             "tag %h link of cell %0d is %0d, expected %0d",
             rec.tag,
             cell_id,
             link_next[cell_id],
             expected
             ));
      end
      cell_id = expected;
    end
    for (int k = 0; k < int'(rec.length); k++) begin
      cell_id = int'(pkt.cells[k*CELL_SLOT_W+:CELL_SLOT_W]);
      cell_state[cell_id] = STORED;
      pool.push_back(cell_id);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Driver: inputs for the coming rising edge
  // ---------------------------------------------------------------------------
  task automatic drive();
    logic [LANES-1:0] next_rec_valid = '0;
    logic [LANES-1:0] next_rel_valid = '0;
    logic [LANES-1:0] next_rel_last = '0;
    int released = -1;

    for (int lane = 0; lane < LANES; lane++) begin
      int length = $urandom_range(max_len, min_len);
      if (rst_n && init_done && send_enable && credits[lane] > 0 && chance(
              send_pct
          ) && (oversubscribe || referenced + pending_cells + length <= NUM_CELLS)) begin
        record_t rec;
        rec.tag    = TAG_W'((lane << (TAG_W - 1)) | (tag_count[lane] & 16'h7fff));
        rec.length = LEN_W'(length);
        rec.dest   = NUM_PORTS'($urandom);
        rec.cls    = CLASS_W'($urandom);
        for (int p = 0; p < NUM_PORTS; p++) rec.seq[p*SEQ_W+:SEQ_W] = SEQ_W'($urandom);
        rec.charge = 1'($urandom);
        rec.group  = GROUP_W'($urandom);
        rec.copies = COPY_W'($urandom_range(NUM_PORTS, 1));
        rec.sent   = cycle;
        tag_count[lane]++;
        credits[lane]--;
        pending_cells += length;
        sent_q[lane].push_back(rec);
        next_rec_valid[lane] = 1'b1;
        rec_tag[lane*TAG_W+:TAG_W] = rec.tag;
        rec_length[lane*LEN_W+:LEN_W] = rec.length;
        rec_dest[lane*NUM_PORTS+:NUM_PORTS] = rec.dest;
        rec_class[lane*CLASS_W+:CLASS_W] = rec.cls;
        rec_seq[lane*NUM_PORTS*SEQ_W+:NUM_PORTS*SEQ_W] = rec.seq;
        rec_charge[lane] = rec.charge;
        rec_group[lane*GROUP_W+:GROUP_W] = rec.group;
        rec_copies[lane*COPY_W+:COPY_W] = rec.copies;
      end
      m_grant_ready[lane] = chance(ready_pct);
      cmp_ready[lane] = chance(cmp_pct);
    end
    rec_valid = next_rec_valid;

    // Releases of stored cells, two into one bank now and then
    for (int lane = 0; lane < LANES; lane++) begin
      int pick = -1;
      if (release_once && lane == 0 && pool.size() != 0) begin
        pick = $urandom_range(pool.size() - 1, 0);
        release_once = 0;
      end else if (rst_n && pool.size() != 0 && chance(release_pct)) begin
        int start = $urandom_range(pool.size() - 1, 0);
        int want_bank = (released >= 0 && chance(same_bank_pct)) ? bank_of(released) : -1;
        for (int k = 0; k < pool.size() && pick < 0; k++) begin
          int idx = (start + k) % pool.size();
          if (release_banks[bank_of(
                  pool[idx]
              )] && (want_bank < 0 || bank_of(
                  pool[idx]
              ) == want_bank)) begin
            pick = idx;
          end
        end
        if (pick < 0 && want_bank >= 0) begin
          for (int k = 0; k < pool.size() && pick < 0; k++) begin
            if (release_banks[bank_of(pool[k])]) pick = k;
          end
        end
      end
      if (pick >= 0) begin
        released = pool[pick];
        pool.delete(pick);
        next_rel_valid[lane] = 1'b1;
        next_rel_last[lane] = 1'b1;
        rel_cell[lane*CELL_W+:CELL_W] = CELL_W'(released);
      end else if (rst_n && chance(noise_pct)) begin
        // A departure that is not the last copy frees nothing
        next_rel_valid[lane] = 1'b1;
        rel_cell[lane*CELL_W+:CELL_W] = CELL_W'($urandom);
      end
    end
    rel_valid = next_rel_valid;
    rel_last  = next_rel_last;
  endtask

  // Inputs change at the falling edge, so they are stable around the rising
  // edge for the design and the bound checker. The monitor then checks the
  // events of the coming rising edge.
  always @(negedge clk) begin
    cycle++;
    drive();
    monitor();
    if (cycle > cycle_limit) $fatal(1, "watchdog: %0d cycles", cycle_limit);
  end

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset(input int length);
    rst_n <= 1'b0;
    wait_cycles(length);
    rst_n <= 1'b1;
    wait_cycles(1);
    while (init_done !== 1'b1) wait_cycles(1);
  endtask

  function automatic int busy();
    int count = pool.size();
    for (int lane = 0; lane < LANES; lane++) begin
      count += sent_q[lane].size() + cmp_q[lane].size();
    end
    return count;
  endfunction

  function automatic int work_left();
    int count = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      count += sent_q[lane].size() + cmp_q[lane].size();
    end
    return count;
  endfunction

  // Stop sending, let every packet complete, then return every cell
  task automatic drain();
    send_enable   = 0;
    release_banks = '1;
    if (ready_pct == 0) ready_pct = 50;
    if (cmp_pct == 0) cmp_pct = 50;
    if (release_pct == 0) release_pct = 50;
    while (busy() != 0) wait_cycles(1);
    wait_cycles(4);
    if (obs_free_cells !== COUNT_W'(NUM_CELLS)) begin
      fail($sformatf("free count %0d after drain", obs_free_cells));
    end
    if (m_grant_valid !== '0 || cmp_valid !== '0) fail("outputs valid after drain");
  endtask

  // Fill the buffer with granted and stored cells, holding every release
  task automatic fill_buffer();
    int saved = release_pct;
    release_pct = 0;
    send_enable = 1;
    while (referenced + pending_cells < NUM_CELLS) wait_cycles(1);
    send_enable = 0;
    while (work_left() != 0) wait_cycles(1);
    release_pct = saved;
  endtask

  task automatic run_random(input int count);
    send_enable = 1;
    wait_cycles(run_cycles > 0 ? run_cycles : count);
  endtask

  // Only the banks in the mask get cells back while both lanes keep granting
  task automatic restricted_banks(input logic [BANKS-1:0] mask);
    fill_buffer();
    release_banks = mask;
    grants_total[0] = 0;
    grants_total[1] = 0;
    min_len = 2;
    max_len = 6;
    send_enable = 1;
    wait_cycles(30 * NUM_CELLS);
    send_enable = 0;
    while (work_left() != 0) wait_cycles(1);
    $display("restricted grants: lane 0 %0d, lane 1 %0d", grants_total[0], grants_total[1]);
    if (grants_total[0] * 3 < grants_total[1] || grants_total[1] * 3 < grants_total[0]) begin
      fail("lanes did not share the remaining banks");
    end
  endtask

  // Both lanes wait with one-cell packets and cells come back one at a time
  task automatic last_cell();
    fill_buffer();
    oversubscribe = 1;
    min_len = 1;
    max_len = 1;
    ready_pct = 100;
    cmp_pct = 100;
    release_pct = 0;
    noise_pct = 0;
    send_pct = 100;
    send_enable = 1;
    wait_cycles(20);
    grants_total[0] = 0;
    grants_total[1] = 0;
    alternations = 0;
    repeats = 0;
    last_grant_lane = -1;
    for (int round = 0; round < 40; round++) begin
      release_once = 1;
      wait_cycles(12);
      if (grants_total[0] + grants_total[1] != round + 1) begin
        fail($sformatf(
             "%0d cells released, %0d granted", round + 1, grants_total[0] + grants_total[1]));
      end
    end
    if (repeats != 0) fail($sformatf("lanes did not take turns, %0d repeats", repeats));
    $display("last cell grants: lane 0 %0d, lane 1 %0d", grants_total[0], grants_total[1]);
    oversubscribe = 0;
    send_enable = 0;
    release_pct = 50;
    ready_pct = 70;
    cmp_pct = 70;
  endtask

  // Every pointer is granted once per round, then all come back
  task automatic recycle(input int rounds);
    bit seen[NUM_CELLS];
    min_len = 1;
    max_len = (MAX_PKT_CELLS < 4) ? MAX_PKT_CELLS : 4;
    for (int round = 0; round < rounds; round++) begin
      release_pct = 0;
      fill_buffer();
      wait_cycles(2);
      if (obs_free_cells !== '0) begin
        fail($sformatf("round %0d free count %0d with every cell stored", round, obs_free_cells));
      end
      if (pool.size() != NUM_CELLS) begin
        fail($sformatf("round %0d holds %0d stored cells", round, pool.size()));
      end
      foreach (seen[c]) seen[c] = 0;
      foreach (pool[k]) begin
        if (seen[pool[k]]) fail($sformatf("round %0d granted cell %0d twice", round, pool[k]));
        seen[pool[k]] = 1;
      end

      // Return in bursts so banks see both single and paired releases
      release_pct = (round % 2 == 0) ? 100 : 40;
      same_bank_pct = (round % 3 == 0) ? 100 : 30;
      while (pool.size() != 0) wait_cycles(1);
      release_pct = 0;
      wait_cycles(4);
      if (obs_free_cells !== COUNT_W'(NUM_CELLS)) begin
        fail($sformatf("round %0d free count %0d after every release", round, obs_free_cells));
      end
    end
    release_pct = 50;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    void'($value$plusargs("CYCLES=%d", cycle_limit));
    void'($value$plusargs("RUN=%d", run_cycles));
    model_reset();
    for (int lane = 0; lane < LANES; lane++) begin
      tag_count[lane] = 0;
      grants_total[lane] = 0;
    end
    $display("TEST %s NUM_CELLS %0d", test_name, NUM_CELLS);
    apply_reset(5);

    case (test_name)
      "random": begin
        run_random(20 * NUM_CELLS);
      end
      "full_speed": begin
        ready_pct = 100;
        cmp_pct = 100;
        send_pct = 100;
        release_pct = 100;
        same_bank_pct = 50;
        min_len = 1;
        max_len = 4;
        check_gaps = 1;
        run_random(8000);
        check_gaps = 0;
      end
      "sparse_records": begin
        ready_pct = 100;
        cmp_pct = 100;
        send_pct = 40;
        release_pct = 100;
        min_len = 1;
        max_len = 2;
        check_gaps = 1;
        run_random(8000);
        check_gaps = 0;
      end
      "long_packets": begin
        min_len = MAX_PKT_CELLS / 2;
        max_len = MAX_PKT_CELLS;
        run_random(20 * NUM_CELLS);
      end
      "same_bank_release": begin
        same_bank_pct = 100;
        release_pct   = 90;
        run_random(20 * NUM_CELLS);
        if (same_bank_pairs == 0) fail("no two releases into one bank in one cycle");
      end
      "one_bank": begin
        restricted_banks(4'b0100);
      end
      "two_banks": begin
        restricted_banks(4'b1001);
      end
      "last_cell": begin
        last_cell();
      end
      "completion_stall": begin
        cmp_pct = 10;
        min_len = 1;
        max_len = 3;
        run_random(10 * NUM_CELLS);
        cmp_pct = 0;
        wait_cycles(200);
        cmp_pct = 100;
        wait_cycles(200);
      end
      "recycle": begin
        recycle(12);
      end
      "reset_mid": begin
        for (int round = 0; round < 3; round++) begin
          run_random(5 * NUM_CELLS + $urandom_range(NUM_CELLS, 0));
          send_enable = 0;
          apply_reset(4 + $urandom_range(4, 0));
        end
        run_random(10 * NUM_CELLS);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    drain();
    $display("grants: lane 0 %0d, lane 1 %0d, paired link writes %0d, paired releases %0d",
             grants_total[0], grants_total[1], link_pairs, same_bank_pairs);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
