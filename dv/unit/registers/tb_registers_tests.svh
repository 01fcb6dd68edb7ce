// =============================================================================
// tb_registers_tests.svh : test bodies of the registers testbench
// =============================================================================

  // ---------------------------------------------------------------------------
  // Configuration model
  // ---------------------------------------------------------------------------
  bit [31:0] shadow_model[bit [15:0]];
  bit [31:0] active_model[bit [15:0]];

  function automatic void model_reset;
    bit [15:0] list[$];
    int kind;
    bit [31:0] reset_value;
    bit [31:0] mask;
    all_offsets(list);
    shadow_model.delete();
    foreach (list[i]) begin
      map_entry(list[i], kind, reset_value, mask);
      if (kind == KIND_RW) shadow_model[list[i]] = reset_value;
    end
    active_model = shadow_model;
  endfunction

  function automatic bit shadowed(input [15:0] addr);
    if (addr >= 16'h0300 && addr < 16'h0400) return 0;
    if (addr >= 16'h1000 && addr < 16'h2000 && addr[3:2] == 2'd3) return 0;
    return 1;
  endfunction

  // The commit check of the specification, over the shadow model
  function automatic bit commit_fits;
    longint sum = shadow_model[16'h0100] + shadow_model[16'h0104];
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int policy = shadow_model[16'h1000+16*q] & 7;
      if (policy == 1) sum += shadow_model[16'h1008+16*q];
      if (policy == 3 || policy == 4) sum += shadow_model[16'h1004+16*q];
    end
    return sum <= NUM_CELLS;
  endfunction

  task automatic check_cfg(input string what);
    int bad = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      bit [31:0] policy = active_model[16'h1000+16*q];
      bit [31:0] sched = shadow_model[16'h100C+16*q];
      if (cfg_policy[q*3+:3] !== policy[2:0]) bad++;
      if (cfg_alpha[q*3+:3] !== policy[6:4]) bad++;
      if (cfg_min[q*COUNT_W+:COUNT_W] !== active_model[16'h1004+16*q][COUNT_W-1:0]) bad++;
      if (cfg_max[q*COUNT_W+:COUNT_W] !== active_model[16'h1008+16*q][COUNT_W-1:0]) bad++;
      if (cfg_level[q*3+:3] !== sched[2:0]) bad++;
      if (cfg_quantum[q*8+:8] !== sched[15:8]) bad++;
    end
    for (int r = 0; r < NUM_PRIOS; r++) begin
      if (cfg_group_limit[r*COUNT_W+:COUNT_W] !== active_model[16'h0200+16*r][COUNT_W-1:0]) bad++;
      if (cfg_headroom_limit[r*COUNT_W+:COUNT_W] !== active_model[16'h0204+16*r][COUNT_W-1:0])
        bad++;
      if (cfg_xoff[r*COUNT_W+:COUNT_W] !== active_model[16'h0208+16*r][COUNT_W-1:0]) bad++;
      if (cfg_xon[r*COUNT_W+:COUNT_W] !== active_model[16'h020C+16*r][COUNT_W-1:0]) bad++;
    end
    for (int p = 0; p < NUM_PORTS; p++)
      if (cfg_credit_limit[p*8+:8] !== shadow_model[16'h0300+4*p][7:0]) bad++;
    if (cfg_shared_size !== active_model[16'h0100][COUNT_W-1:0]) bad++;
    if (cfg_headroom_size !== active_model[16'h0104][COUNT_W-1:0]) bad++;
    if (cfg_desc_reserve !== active_model[16'h0108][DCOUNT_W-1:0]) bad++;
    if (cfg_lossless !== active_model[16'h010C][NUM_PRIOS-1:0]) bad++;
    if (cfg_shared_xoff_margin !== active_model[16'h0110][COUNT_W-1:0]) bad++;
    if (cfg_shared_xon_margin !== active_model[16'h0114][COUNT_W-1:0]) bad++;
    if (cfg_desc_xoff_margin !== active_model[16'h0118][DCOUNT_W-1:0]) bad++;
    if (cfg_desc_xon_margin !== active_model[16'h011C][DCOUNT_W-1:0]) bad++;
    if (bad != 0) fail($sformatf("%s: %0d cfg fields differ from the active set", what, bad));
  endtask

  task automatic write_model(input [15:0] addr, input [31:0] data);
    int kind;
    bit [31:0] reset_value;
    bit [31:0] mask;
    map_entry(addr, kind, reset_value, mask);
    must_write(addr, data);
    shadow_model[addr] = data & mask;
    if (!shadowed(addr)) active_model[addr] = data & mask;
  endtask

  task automatic commit(output bit refused);
    bit [31:0] error_word;
    bit error;
    bit expect_pass = commit_fits();
    must_write(16'h000C, 32'h1);
    must_write(16'h0008, 32'h1);

    // PREADY is held until the commit has ended, so the outputs already hold
    // the outcome when the write completes
    if (expect_pass) active_model = shadow_model;
    check_cfg("as the commit write completes");
    apb_read(16'h000C, error_word, error);
    refused = error_word[0];
    if (refused == expect_pass)
      fail($sformatf("commit: model expects %s, ERROR.COMMIT_REFUSED is %0d",
                     expect_pass ? "pass" : "refusal", refused));
    expect_read(16'h0004, 32'h1, "STATUS after commit");
  endtask

  // ---------------------------------------------------------------------------
  // Reset values of every mapped register
  // ---------------------------------------------------------------------------
  task automatic test_reset_values;
    bit [15:0] list[$];
    int kind;
    bit [31:0] reset_value;
    bit [31:0] mask;
    all_offsets(list);
    foreach (list[i]) begin
      map_entry(list[i], kind, reset_value, mask);
      if (kind == KIND_OBSERVE) reset_value = observed_value(list[i]);
      expect_read(list[i], reset_value, "reset value");
    end
    model_reset();
    check_cfg("reset");
    $display("read %0d registers", list.size());
  endtask

  // ---------------------------------------------------------------------------
  // Access type of every mapped register
  // ---------------------------------------------------------------------------
  task automatic test_access_types;
    bit [15:0] list[$];
    int kind;
    bit [31:0] reset_value;
    bit [31:0] mask;
    bit [31:0] data;
    @(negedge clk);
    obs_free_cells = COUNT_W'($urandom);
    obs_buffer_used = COUNT_W'($urandom);
    obs_shared_used = COUNT_W'($urandom);
    obs_headroom_used = COUNT_W'($urandom);
    obs_desc_used = DCOUNT_W'($urandom);
    for (int q = 0; q < NUM_QUEUES; q++) obs_queue_count[q*COUNT_W+:COUNT_W] = COUNT_W'($urandom);
    for (int w = 0; w < PAUSE_WORDS; w++) pause_state[w*32+:32] = $urandom;
    model_reset();
    all_offsets(list);
    foreach (list[i]) begin
      map_entry(list[i], kind, reset_value, mask);
      data = $urandom;
      case (kind)
        KIND_RO: begin
          must_write(list[i], data);
          expect_read(list[i], reset_value, "read-only after write");
        end
        KIND_WO: begin
          must_write(list[i], data & ~32'h1);
          expect_read(list[i], 0, "write-only");
        end
        KIND_RW: begin
          write_model(list[i], data);
          expect_read(list[i], data & mask, "read-write");
        end
        KIND_RW1C: begin
          must_write(list[i], 32'hFFFFFFFF);
          expect_read(list[i], 0, "RW1C with nothing set");
        end
        KIND_COUNTER: begin
          must_write(list[i], data);
          expect_read(list[i], 0, "counter after clear");
        end
        KIND_MARK: begin
          expect_read(list[i], (list[i] >= 16'h2400 && list[i] < 16'h2800) ?
                      observed_value(list[i] - 16'h0400) : (list[i] == 16'h0040) ?
                      obs_buffer_used : (list[i] == 16'h0044) ? obs_shared_used :
                      (list[i] == 16'h0048) ? obs_headroom_used : (list[i] == 16'h004C) ?
                      obs_desc_used : 0, "watermark of a constant input");
        end
        default: begin
          must_write(list[i], data);
          expect_read(list[i], observed_value(list[i]), "observed input after write");
        end
      endcase
    end
    check_cfg("after writes without commit");
    $display("checked %0d registers", list.size());
  endtask

  // ---------------------------------------------------------------------------
  // Byte strobes
  // ---------------------------------------------------------------------------
  task automatic test_byte_strobes;
    bit [15:0] targets[$] = '{16'h0100, 16'h010C, 16'h0204, 16'h0310, 16'h1010, 16'h101C,
                               16'h17FC, 16'h1008};
    bit [31:0] value;
    bit [31:0] unused;
    bit error;
    int kind;
    bit [31:0] reset_value;
    bit [31:0] mask;
    model_reset();
    for (int round = 0; round < 40; round++) begin
      bit [15:0] addr = targets[$urandom_range(targets.size() - 1)];
      bit [3:0] strb = 4'($urandom);
      bit [31:0] data = $urandom;
      bit [31:0] lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      map_entry(addr, kind, reset_value, mask);
      apb_access(1'b1, addr, data, strb, unused, error);
      if (error) fail("strobed write: PSLVERR");
      value = ((shadow_model[addr] & ~lanes) | (data & lanes)) & mask;
      shadow_model[addr] = value;
      if (!shadowed(addr)) active_model[addr] = value;
      expect_read(addr, value, $sformatf("after write with PSTRB 0x%0h", strb));
    end
    check_cfg("after strobed writes");

    // Strobes on counters, watermarks and the commit
    @(negedge clk);
    obs_buffer_used = 100;
    repeat (4) @(negedge clk);
    obs_buffer_used = 10;
    repeat (4) @(negedge clk);
    apb_access(1'b1, 16'h0040, 32'd0, 4'h0, unused, error);
    expect_read(16'h0040, 100, "watermark after a write without strobes");
    apb_access(1'b1, 16'h0040, 32'd0, 4'h8, unused, error);
    expect_read(16'h0040, 10, "watermark after a write of one byte");
    must_write(16'h0100, NUM_CELLS + 1);
    apb_access(1'b1, 16'h0008, 32'h1, 4'h2, unused, error);
    expect_read(16'h000C, 0, "CONTROL write without lane 0 starts no commit");
    apb_access(1'b1, 16'h0008, 32'h1, 4'h1, unused, error);
    expect_read(16'h000C, 1, "CONTROL write with lane 0 starts a commit");
    apb_access(1'b1, 16'h000C, 32'h1, 4'h2, unused, error);
    expect_read(16'h000C, 1, "RW1C outside the selected lane");
    apb_access(1'b1, 16'h000C, 32'h1, 4'h1, unused, error);
    expect_read(16'h000C, 0, "RW1C in the selected lane");
  endtask

  // ---------------------------------------------------------------------------
  // Shadow and active sets and the commit
  // ---------------------------------------------------------------------------
  task automatic randomize_config(input int scale);
    write_model(16'h0100, $urandom_range(NUM_CELLS));
    write_model(16'h0104, $urandom_range(NUM_CELLS / 4));
    for (int a = 16'h0108; a <= 16'h011C; a += 4) write_model(16'(a), $urandom);
    for (int r = 0; r < NUM_PRIOS; r++)
      for (int k = 0; k < 4; k++) write_model(16'(16'h0200 + 16 * r + 4 * k), $urandom);
    for (int p = 0; p < NUM_PORTS; p++) write_model(16'(16'h0300 + 4 * p), $urandom);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      write_model(16'(16'h1000 + 16 * q), $urandom);
      write_model(16'(16'h1004 + 16 * q), $urandom_range(scale));
      write_model(16'(16'h1008 + 16 * q), $urandom_range(scale));
      write_model(16'(16'h100C + 16 * q), $urandom);
    end
  endtask

  task automatic test_commit;
    bit refused;
    int pass_count = 0;
    int refuse_count = 0;
    model_reset();
    for (int round = 0; round < 6; round++) begin
      randomize_config((round % 2 == 0) ? 60 : 2000);
      check_cfg("shadow written, before commit");
      commit(refused);
      if (refused) refuse_count++;
      else pass_count++;
      check_cfg("after commit");
    end

    // Exactly at the limit, then one cell over
    for (int q = 0; q < NUM_QUEUES; q++) write_model(16'(16'h1000 + 16 * q), 32'h20);
    write_model(16'h1000, 32'h21);
    write_model(16'h1008, 100);
    write_model(16'h1010, 32'h23);
    write_model(16'h1014, 200);
    write_model(16'h1020, 32'h24);
    write_model(16'h1024, 300);
    write_model(16'h0104, 400);
    write_model(16'h0100, NUM_CELLS - 1000);
    commit(refused);
    if (refused) fail("commit exactly at NUM_CELLS was refused");
    check_cfg("commit at the limit");
    write_model(16'h0100, NUM_CELLS - 999);
    commit(refused);
    if (!refused) fail("commit one cell over NUM_CELLS passed");
    check_cfg("commit one over the limit");
    $display("%0d commits passed, %0d refused", pass_count + 1, refuse_count + 1);
  endtask

  // ---------------------------------------------------------------------------
  // Drop counters
  // ---------------------------------------------------------------------------
  task automatic read_counter_bounded(input int queue, input int cause);
    bit [31:0] data;
    bit error;
    int unsigned low = drop_model[queue][cause];
    apb_read(16'(16'h4000 + 64 * queue + 4 * cause), data, error);
    if (error) fail("drop counter read: PSLVERR");
    else if (data < low || data > drop_model[queue][cause])
      fail($sformatf("DROP_COUNT[%0d][%0d] read in traffic: expected %0d..%0d, seen %0d", queue,
                     cause, low, drop_model[queue][cause], data));
  endtask

  task automatic check_all_counters(input string what);
    repeat (8) @(posedge clk);
    for (int q = 0; q < NUM_QUEUES; q++)
      for (int c = 1; c <= NUM_CAUSES; c++)
        expect_read(16'(16'h4000 + 64 * q + 4 * c), drop_model[q][c],
                    $sformatf("%s DROP_COUNT[%0d][%0d]", what, q, c));
    expect_read(16'h0034, invalid_model, {what, " INVALID_COUNT"});
  endtask

  task automatic run_traffic(input int reads);
    traffic_on = 1;
    for (int i = 0; i < reads; i++)
      read_counter_bounded($urandom_range(NUM_QUEUES - 1), $urandom_range(NUM_CAUSES, 1));
    traffic_on = 0;
  endtask

  task automatic test_drop_counters;
    int unsigned percents[3] = '{100, 50, 3};
    foreach (percents[i]) begin
      drop_percent = percents[i];
      run_traffic(150);
      check_all_counters($sformatf("at %0d%% drops", drop_percent));
    end
    expect_read(16'h000C, 32'h2, "ERROR.INVALID_SEEN after invalid packets");
  endtask

  task automatic test_drop_clear;
    bit error;
    int unsigned count_start;
    int unsigned count_end;
    bit [31:0] data;
    drop_percent = 60;
    run_traffic(40);
    repeat (8) @(posedge clk);
    for (int i = 0; i < 40; i++) begin
      int q = $urandom_range(NUM_QUEUES - 1);
      int c = $urandom_range(NUM_CAUSES, 1);
      must_write(16'(16'h4000 + 64 * q + 4 * c), $urandom);
      drop_model[q][c] = 0;
      expect_read(16'(16'h4000 + 64 * q + 4 * c), 0, "counter after clear");
    end
    must_write(16'h0034, 32'h0);
    invalid_model = 0;
    run_traffic(40);
    check_all_counters("after clears");

    // A clear in traffic keeps every event after it
    traffic_on = 1;
    for (int i = 0; i < 20; i++) begin
      int q = $urandom_range(NUM_QUEUES - 1);
      int c = $urandom_range(NUM_CAUSES, 1);
      count_start = drop_model[q][c];
      must_write(16'(16'h4000 + 64 * q + 4 * c), 0);
      count_end = drop_model[q][c];
      repeat ($urandom_range(30)) @(posedge clk);
      traffic_on = 0;
      repeat (8) @(posedge clk);
      apb_read(16'(16'h4000 + 64 * q + 4 * c), data, error);
      if (data > drop_model[q][c] - count_start || data < drop_model[q][c] - count_end)
        fail($sformatf("clear in traffic of DROP_COUNT[%0d][%0d]: expected %0d..%0d, seen %0d",
                       q, c, drop_model[q][c] - count_end, drop_model[q][c] - count_start, data));
      drop_model[q][c] = data;
      traffic_on = 1;
    end
    traffic_on = 0;
    check_all_counters("after clears in traffic");
  endtask

  task automatic test_drop_reset;
    drop_percent = 40;
    run_traffic(30);
    traffic_on = 1;
    repeat ($urandom_range(200, 20)) @(posedge clk);
    fork
      core_reset(6);
      begin
        @(negedge rst_n);
        traffic_on = 0;
      end
    join
    wait_init();
    check_all_counters("after core reset in traffic");
    for (int q = 0; q < NUM_QUEUES; q++)
      for (int c = 1; c <= NUM_CAUSES; c++)
        if (drop_model[q][c] != 0) fail("model not cleared by reset");
    run_traffic(30);
    check_all_counters("traffic after core reset");
  endtask

  // ---------------------------------------------------------------------------
  // Watermarks
  // ---------------------------------------------------------------------------
  function automatic int unsigned mark_of(input [15:0] addr);
    if (addr >= 16'h2800) return group_mark_model[(addr-16'h2800)/4];
    if (addr >= 16'h2400) return queue_mark_model[(addr-16'h2400)/4];
    return mark_model[(addr-16'h0040)/4];
  endfunction

  task automatic read_mark_bounded(input [15:0] addr);
    bit [31:0] data;
    bit error;
    int unsigned low = mark_of(addr);
    apb_read(addr, data, error);
    if (error || data < low || data > mark_of(addr))
      fail($sformatf("watermark 0x%04h in traffic: expected %0d..%0d, seen %0d", addr, low,
                     mark_of(addr), data));
  endtask

  task automatic check_all_marks(input string what);
    repeat (6) @(posedge clk);
    for (int i = 0; i < 4; i++) expect_read(16'(16'h0040 + 4 * i), mark_model[i], what);
    for (int q = 0; q < NUM_QUEUES; q++)
      expect_read(16'(16'h2400 + 4 * q), queue_mark_model[q], {what, " queue"});
    for (int g = 0; g < NUM_GROUPS; g++)
      expect_read(16'(16'h2800 + 4 * g), group_mark_model[g], {what, " group"});
  endtask

  task automatic test_watermarks;
    for (int round = 0; round < 3; round++) begin
      walk_on = 1;
      for (int i = 0; i < 60; i++) begin
        int pick = $urandom_range(2);
        if (pick == 0) read_mark_bounded(16'(16'h0040 + 4 * $urandom_range(3)));
        else if (pick == 1) read_mark_bounded(16'(16'h2400 + 4 * $urandom_range(NUM_QUEUES - 1)));
        else read_mark_bounded(16'(16'h2800 + 4 * $urandom_range(NUM_GROUPS - 1)));
      end
      walk_on = 0;
      check_all_marks($sformatf("round %0d", round));

      // Restart a few at the frozen value
      must_write(16'h0044, 0);
      mark_model[1] = obs_shared_used;
      for (int i = 0; i < 10; i++) begin
        int q = $urandom_range(NUM_QUEUES - 1);
        int g = $urandom_range(NUM_GROUPS - 1);
        must_write(16'(16'h2400 + 4 * q), 0);
        queue_mark_model[q] = obs_queue_count[q*COUNT_W+:COUNT_W];
        must_write(16'(16'h2800 + 4 * g), 0);
        group_mark_model[g] = obs_group_shared[g*COUNT_W+:COUNT_W] +
            obs_group_headroom[g*COUNT_W+:COUNT_W];
      end
      check_all_marks($sformatf("after restart %0d", round));
    end
    for (int i = 0; i < 4; i++) begin
      bit [31:0] expected;
      case (i)
        0: expected = obs_buffer_used;
        1: expected = obs_shared_used;
        2: expected = obs_headroom_used;
        default: expected = obs_desc_used;
      endcase
      expect_read(16'(16'h0024 + 4 * i), expected, "occupancy register");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sticky error flags
  // ---------------------------------------------------------------------------
  task automatic test_sticky_errors;
    bit [NUM_PORTS-1:0] flags = '0;
    bit refused;
    model_reset();
    for (int round = 0; round < 20; round++) begin
      bit [NUM_PORTS-1:0] pulse = NUM_PORTS'($urandom) & NUM_PORTS'($urandom);
      bit [31:0] clear = $urandom;
      @(posedge clk);
      err_credit_overflow <= pulse;
      @(posedge clk);
      err_credit_overflow <= '0;
      flags |= pulse;
      expect_read(16'h0010, 32'(flags), "CREDIT_OVERFLOW after pulses");
      must_write(16'h0010, clear);
      flags &= ~NUM_PORTS'(clear);
      expect_read(16'h0010, 32'(flags), "CREDIT_OVERFLOW after RW1C");
    end

    // Invalid packets set INVALID_SEEN and count once each
    @(posedge clk);
    drop_valid <= 2'b11;
    drop_invalid <= 2'b11;
    @(posedge clk);
    drop_valid <= 2'b01;
    drop_invalid <= 2'b00;
    @(posedge clk);
    drop_valid <= 2'b10;
    drop_invalid <= 2'b10;
    @(posedge clk);
    drop_valid <= 2'b00;
    drop_invalid <= 2'b00;
    repeat (4) @(posedge clk);
    expect_read(16'h000C, 32'h2, "INVALID_SEEN");
    expect_read(16'h0034, 3, "INVALID_COUNT");
    must_write(16'h000C, 32'h1);
    expect_read(16'h000C, 32'h2, "INVALID_SEEN after clearing the other bit");

    // A refused commit sets COMMIT_REFUSED and leaves INVALID_SEEN
    write_model(16'h0100, NUM_CELLS);
    write_model(16'h0104, 1);
    commit(refused);
    expect_read(16'h000C, 32'h3, "both error flags");
    must_write(16'h000C, 32'h2);
    expect_read(16'h000C, 32'h1, "COMMIT_REFUSED alone");
    must_write(16'h000C, 32'h1);
    expect_read(16'h000C, 32'h0, "no error flag");
    must_write(16'h0034, 32'h5);
    expect_read(16'h0034, 0, "INVALID_COUNT after a write");
  endtask

  // ---------------------------------------------------------------------------
  // Unmapped offsets
  // ---------------------------------------------------------------------------
  task automatic test_unmapped;
    bit [15:0] holes[$] = '{16'h0014, 16'h0018, 16'h001C, 16'h0038, 16'h003C, 16'h0050,
                             16'h0080, 16'h00FC, 16'h0120, 16'h01FC, 16'h0400, 16'h0FFC,
                             16'h3000, 16'h3FFC, 16'h6000, 16'h8000, 16'hFFFC, 16'h0001,
                             16'h0102, 16'h1003, 16'h4005};
    bit [31:0] data;
    bit error;
    int kind;
    bit [31:0] reset_value;
    bit [31:0] mask;
    holes.push_back(16'(16'h0200 + 16 * NUM_PRIOS));
    holes.push_back(16'(16'h0300 + 4 * NUM_PORTS));
    holes.push_back(16'(16'h1000 + 16 * NUM_QUEUES));
    holes.push_back(16'(16'h2000 + 4 * NUM_QUEUES));
    holes.push_back(16'(16'h2400 + 4 * NUM_QUEUES));
    holes.push_back(16'(16'h2800 + 4 * NUM_GROUPS));
    holes.push_back(16'(16'h2C00 + 4 * PAUSE_WORDS));
    holes.push_back(16'(16'h4000 + 64 * NUM_QUEUES + 4));
    for (int q = 0; q < 8; q++) holes.push_back(16'(16'h4000 + 64 * $urandom_range(NUM_QUEUES - 1)));
    for (int c = NUM_CAUSES + 1; c < 16; c++)
      holes.push_back(16'(16'h4000 + 64 * $urandom_range(NUM_QUEUES - 1) + 4 * c));
    for (int i = 0; i < 40; i++) begin
      bit [15:0] addr = 16'($urandom);
      map_entry(addr, kind, reset_value, mask);
      if (kind == KIND_NONE) holes.push_back(addr);
    end

    drop_percent = 50;
    run_traffic(10);
    model_reset();
    foreach (holes[i]) begin
      apb_read(holes[i], data, error);
      if (!error || data !== 0)
        fail($sformatf("read of unmapped 0x%04h: error %0d data 0x%08h", holes[i], error, data));
      apb_write(holes[i], $urandom, error);
      if (!error) fail($sformatf("write of unmapped 0x%04h: no PSLVERR", holes[i]));
    end
    check_cfg("after unmapped writes");
    for (int a = 16'h0100; a < 16'h0120; a += 4) expect_read(16'(a), shadow_model[16'(a)], "shadow");
    expect_read(16'h0200, shadow_model[16'h0200], "shadow");
    expect_read(16'h0300, shadow_model[16'h0300], "credit");
    for (int a = 16'h1000; a < 16'h1010; a += 4) expect_read(16'(a), shadow_model[16'(a)], "queue 0");
    check_all_counters("after unmapped writes");
  endtask

  // ---------------------------------------------------------------------------
  // Access during core reset and initialization, and just after each reset
  // ---------------------------------------------------------------------------
  task automatic expect_error(input bit write, input [15:0] addr, input string what);
    bit [31:0] data;
    bit error;
    apb_access(write, addr, 32'h1234, 4'hF, data, error);
    if (!error || data !== 0)
      fail($sformatf("%s: expected PSLVERR and zero data, seen error %0d data 0x%08h", what, error,
                     data));
  endtask

  task automatic test_core_reset;
    model_reset();
    write_model(16'h0100, 1234);
    write_model(16'h0300, 7);

    // Held in reset
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (20) @(posedge clk);
    expect_error(1'b0, 16'h0000, "read in core reset");
    expect_error(1'b1, 16'h0100, "write in core reset");
    @(posedge pclk);
    rst_n <= 1'b1;

    // First cycle after rst_n rises, then in initialization
    others_done = 0;
    expect_error(1'b0, 16'h0000, "read in the first cycle after core reset");
    expect_error(1'b1, 16'h0104, "write in initialization");
    wait (reg_init_done);
    expect_error(1'b1, 16'h0104, "write while another unit initializes");
    @(posedge pclk);
    others_done = 1;
    expect_read(16'h0000, 32'h49434B01, "ID in the first cycle after initialization");
    model_reset();
    expect_read(16'h0100, NUM_CELLS, "SHARED_SIZE back at reset");
    expect_read(16'h0104, 0, "HEADROOM_SIZE unchanged by writes in initialization");
    expect_read(16'h0300, 32, "CREDIT_LIMIT back at reset");
    check_cfg("after core reset");

    // First cycle after presetn rises
    write_model(16'h0100, 777);
    @(posedge pclk);
    presetn <= 1'b0;
    repeat (5) @(posedge pclk);
    presetn <= 1'b1;
    expect_read(16'h0100, 777, "read in the first cycle after APB reset");
    write_model(16'h0104, 55);
    expect_read(16'h0104, 55, "write after APB reset");
  endtask

  task automatic test_core_reset_mid;
    bit [31:0] data;
    bit error;
    bit refused;
    int completed = 0;
    int errored = 0;
    for (int round = 0; round < 24; round++) begin
      bit [15:0] addr = (round % 3 == 0) ? 16'h0008 : (round % 3 == 1) ? 16'h0100 : 16'h0104;
      bit write = (round % 3 != 2);
      bit [31:0] value = (addr == 16'h0008) ? 32'h1 : 32'($urandom_range(NUM_CELLS));
      model_reset();
      write_model(16'h0104, 99);
      fork
        apb_access(write, addr, value, 4'hF, data, error);
        begin
          repeat ($urandom_range(60)) @(posedge clk);
          rst_n <= 1'b0;
          repeat ($urandom_range(10, 4)) @(posedge clk);
          rst_n <= 1'b1;
        end
      join
      if (error) begin
        errored++;
        if (data !== 0) fail("errored transfer returned data");
      end else begin
        completed++;
        if (!write && data !== 99)
          fail($sformatf("read completed through a core reset with 0x%08h", data));
      end
      wait_init();
      model_reset();
      expect_read(16'h0104, 0, "HEADROOM_SIZE after core reset");
      expect_read(16'h0100, NUM_CELLS, "SHARED_SIZE after core reset");
      check_cfg("after core reset in a transfer");
      write_model(16'h0100, 5);
      expect_read(16'h0100, 5, "access after core reset");
      commit(refused);
      check_cfg("commit after core reset");
    end
    $display("%0d transfers completed, %0d ended with PSLVERR", completed, errored);
    if (errored == 0) fail("no transfer met the core reset");
  endtask

  task automatic test_apb_reset_mid;
    bit [31:0] data;
    bit error;
    int abandoned = 0;
    model_reset();
    for (int round = 0; round < 30; round++) begin
      bit write = round[0];
      bit [31:0] old_value = shadow_model[16'h0104];
      bit [31:0] abandoned_value = $urandom_range(1000, 1);
      bit [31:0] new_value = $urandom_range(2000, 1001);
      fork
        apb_access(write, write ? 16'h0104 : 16'h0000, abandoned_value, 4'hF, data, error);
        begin
          repeat ($urandom_range(14)) @(posedge pclk);
          presetn <= 1'b0;
          repeat ($urandom_range(8, 4)) @(posedge pclk);
          presetn <= 1'b1;
        end
      join
      if (last_abandoned) begin
        abandoned++;
        wait (presetn);
      end else if (presetn) begin
        if (!write && data !== 32'h49434B01) fail("read completed before APB reset with bad data");
        wait (!presetn);
        wait (presetn);
      end

      // The next access is served normally and sees no phantom transfer
      apb_read(16'h0100, data, error);
      if (error || data !== shadow_model[16'h0100])
        fail($sformatf("first read after APB reset: error %0d data 0x%08h", error, data));
      apb_read(16'h0104, data, error);
      if (data !== old_value && !(write && data === abandoned_value))
        fail($sformatf("abandoned write left 0x%08h", data));
      write_model(16'h0104, new_value);
      repeat ($urandom_range(40)) @(posedge clk);
      expect_read(16'h0104, new_value, "no replay of the abandoned write");
    end
    $display("%0d transfers abandoned", abandoned);
    if (abandoned == 0) fail("no transfer was abandoned");
  endtask

  // ---------------------------------------------------------------------------
  // APB reset at the edge after a transfer starts
  // ---------------------------------------------------------------------------
  // The abandoned transfer counts as passed to the core when the core goes
  // active for it. A write passed on must then be performed whole, and one
  // that was not must leave every register as it was.
  bit victim_armed = 0;

  task automatic crossing_traffic(input bit [15:0] watched[$]);
    bit [15:0] addr = watched[$urandom_range(watched.size()-1)];
    case ($urandom_range(
        2
    ))
      0:       expect_read(16'h0000, 32'h49434B01, "ID between the APB resets");
      1:       expect_read(addr, shadow_model[addr], "read between the APB resets");
      default: write_model(addr, $urandom);
    endcase
  endtask

  task automatic test_apb_reset_after_req;
    bit [15:0] watched[$] = '{
        16'h0104,
        16'h0110,
        16'h0114,
        16'h0204,
        16'h0300,
        16'h031C,
        16'h100C,
        16'h1014
    };
    bit [15:0] list[$];
    int taken_writes = 0;
    int kept_writes = 0;
    model_reset();
    foreach (watched[i]) write_model(watched[i], $urandom);

    for (int round = 0; round < 40; round++) begin
      bit write = (round % 4 != 3);
      bit [15:0] target = watched[$urandom_range(watched.size()-1)];
      bit [15:0] other = watched[$urandom_range(watched.size()-1)];
      bit [3:0] strb = (round % 3 == 0) ? 4'hF : {3'($urandom), 1'b1};
      bit [31:0] lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      bit [31:0] data = $urandom;
      bit [31:0] old_value;
      bit [31:0] new_value;
      bit [31:0] first_data;
      bit first_error;
      bit [31:0] other_data = $urandom;
      bit taken = 0;
      bit abandoned = 0;
      int kind;
      bit [31:0] reset_value;
      bit [31:0] mask;
      map_entry(target, kind, reset_value, mask);

      fork
        begin
          bit [31:0] unused;
          bit error;
          repeat ($urandom_range(3, 1)) crossing_traffic(watched);
          old_value = shadow_model[target];
          new_value = ((old_value & ~lanes) | (data & lanes)) & mask;
          if (new_value == old_value) begin
            data = ~data;
            new_value = ((old_value & ~lanes) | (data & lanes)) & mask;
          end
          victim_armed = 1;
          apb_access(write, target, data, strb, unused, error);
          victim_armed = 0;
          abandoned = last_abandoned;
        end

        // presetn is low at the first edge after the one that raised req
        begin
          wait (victim_armed && dut.apb_req === 1'b1);
          @(negedge pclk);
          presetn = 1'b0;
          repeat ($urandom_range(7, 4)) @(posedge pclk);
          presetn <= 1'b1;

          // Access set up in the first cycle after the reset
          if (round % 2 == 0) apb_read(target, first_data, first_error);
          else apb_access(1'b1, other, other_data, 4'hF, first_data, first_error);
        end

        begin
          wait (victim_armed && dut.apb_req === 1'b1);
          fork
            begin
              @(posedge dut.active_reg);
              taken = 1;
            end
            repeat (40) @(posedge clk);
          join_any
          disable fork;
        end
      join

      if (!abandoned) fail("transfer completed through the APB reset");
      if (first_error) fail("first access after the APB reset: PSLVERR");
      if (write && taken) begin
        taken_writes++;
        shadow_model[target] = new_value;
        if (!shadowed(target)) active_model[target] = new_value;
      end else if (write) begin
        kept_writes++;
      end
      if (round % 2 == 0 && first_data !== shadow_model[target])
        fail($sformatf(
             "%s 0x%04h %s: first read after the APB reset 0x%08h, old 0x%08h, new 0x%08h",
             write ? "write" : "read",
             target,
             taken ? "taken by the core" : "not taken",
             first_data,
             old_value,
             new_value
             ));
      if (round % 2 == 1) begin
        map_entry(other, kind, reset_value, mask);
        shadow_model[other] = other_data & mask;
        if (!shadowed(other)) active_model[other] = other_data & mask;
      end
      foreach (watched[i])
      expect_read(watched[i], shadow_model[watched[i]], $sformatf(
                  "round %0d, %s 0x%04h %s",
                  round,
                  write ? "write" : "read",
                  target,
                  taken ? "taken by the core" : "not taken"
                  ));
    end

    // Every read-write register and the configuration outputs
    all_offsets(list);
    foreach (list[i]) begin
      if (shadow_model.exists(list[i]))
        expect_read(list[i], shadow_model[list[i]], "whole map after the APB resets");
    end
    check_cfg("after the APB resets");
    $display("%0d abandoned writes taken by the core, %0d not taken", taken_writes, kept_writes);
    if (taken_writes == 0) fail("no abandoned write reached the core");
  endtask

  // ---------------------------------------------------------------------------
  // Core reset just after the core answers a read
  // ---------------------------------------------------------------------------
  // The APB side samples the answer one pclk cycle after it sees the
  // acknowledge, so the core reset is placed from the edge after the answer
  // to a few edges later. The read must end with PSLVERR and zero data, or
  // with the value written before.
  task automatic test_core_reset_answered;
    int completed = 0;
    int errored = 0;
    for (int round = 0; round < 40; round++) begin
      bit [31:0] value = 32'($urandom_range(NUM_CELLS, 1));
      bit [31:0] data;
      bit error;
      int delay = round % 4;
      model_reset();
      write_model(16'h0104, value);
      fork
        apb_read(16'h0104, data, error);
        begin
          wait (dut.apb_req === 1'b1);
          wait (dut.ack_reg === 1'b1);
          repeat (delay) @(posedge clk);
          rst_n <= 1'b0;
          repeat ($urandom_range(8, 4)) @(posedge clk);
          rst_n <= 1'b1;
        end
      join
      if (error) begin
        errored++;
        if (data !== 0) fail($sformatf("read ended with PSLVERR and data 0x%08h", data));
      end else begin
        completed++;
        if (data !== value)
          fail($sformatf(
               "read answered %0d core cycles before the core reset returned 0x%08h, wrote 0x%08h",
               delay,
               data,
               value
               ));
      end
      wait_init();
    end
    $display("%0d reads completed, %0d ended with PSLVERR", completed, errored);
  endtask

  // ---------------------------------------------------------------------------
  // One event on each lane, checked against its neighbours
  // ---------------------------------------------------------------------------
  task automatic test_drop_single;
    @(posedge clk);
    drop_valid <= 2'b11;
    drop_class <= {CLASS_W'(NUM_CLASSES - 1), CLASS_W'(0)};
    drop_cause <= '0;
    drop_cause[0+:CAUSE_W] <= 4'd2;
    drop_cause[(NUM_PORTS+NUM_PORTS-1)*CAUSE_W+:CAUSE_W] <= 4'd8;
    @(posedge clk);
    drop_valid <= 2'b00;
    repeat (4) @(posedge clk);
    expect_read(16'h4008, 1, "first lane event");
    expect_read(16'h4008, 1, "first lane event read again");
    expect_read(16'h4004, 0, "cause 1 of queue 0");
    expect_read(16'h400C, 0, "cause 3 of queue 0");
    expect_read(16'(16'h4000 + 64 * (NUM_QUEUES - 1) + 32), 1, "second lane event");
    expect_read(16'(16'h4000 + 64 * (NUM_QUEUES - 1) + 28), 0, "cause 7 of the last queue");
    expect_read(16'(16'h4000 + 64 * (NUM_QUEUES - 2) + 32), 0, "neighbour queue");
  endtask
