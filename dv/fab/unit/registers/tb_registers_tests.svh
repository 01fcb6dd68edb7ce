// =============================================================================
// tb_registers_tests.svh : tests of the fabric registers unit testbench
// =============================================================================

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
localparam WRAP_NODE = NUM_NODES - 1;

// A write whose outcome the test states as well as the model
task automatic write_expect(input [15:0] addr, input [31:0] data, input [3:0] strb,
                            input bit refused, input string what);
  bit [31:0] rdata;
  bit error;
  bit abandoned;
  apb_access(1'b1, addr, data, strb, rdata, error, abandoned);
  if (error !== refused)
    fail($sformatf(
         "%s: write 0x%04h data 0x%08h strobes %b: %s, expected %s",
         what,
         addr,
         data,
         strb,
         error ? "PSLVERR" : "OKAY",
         refused ? "PSLVERR" : "OKAY"
         ));
  if (error !== expect_error) fail($sformatf("%s: model and test disagree on 0x%04h", what, addr));
endtask

// One cycle of a single event, driven between clock edges
task automatic pulse(input int which, input int node, input int code);
  @(negedge clk);
  case (which)
    0: begin
      drop_valid[0] <= 1'b1;
      drop_src[0+:NODE_W] <= NODE_W'(node);
      drop_cause[1:0] <= 2'(code);
    end
    1: begin
      tx_event_valid[1] <= 1'b1;
      tx_event_dest[NODE_W+:NODE_W] <= NODE_W'(node);
      tx_event_kind[3:2] <= 2'(code);
    end
    default: link_discarded[node] <= 1'b1;
  endcase
  @(negedge clk);
  drop_valid <= '0;
  tx_event_valid <= '0;
  link_discarded <= '0;
endtask

function automatic [15:0] random_offset();
  bit [15:0] list[$];
  mapped_offsets(list);
  return list[$urandom_range(list.size()-1)];
endfunction

function automatic [15:0] random_counter();
  int kind, index, slot;
  bit [15:0] addr;
  do begin
    addr = random_offset();
    decode(addr, kind, index, slot);
  end while (kind < KIND_RX);
  return addr;
endfunction

// Any offset, mapped or not, aligned or not
function automatic [15:0] random_address();
  case ($urandom_range(
      5
  ))
    0: return 16'($urandom);
    1: return random_offset() + 16'($urandom_range(3));
    default: return random_offset();
  endcase
endfunction

// -----------------------------------------------------------------------------
// Reset values
// -----------------------------------------------------------------------------
task automatic test_reset_values;
  check_outputs("after reset");
  expect_read(ADDR_ID, 32'h49434602, "ID");
  expect_read(ADDR_STATUS, 32'd0, "STATUS");
  expect_read(ADDR_ERROR, 32'd0, "ERROR");
  expect_read(ADDR_NODE_CONTROL, 32'd0, "NODE_CONTROL");
  expect_read(ADDR_NODE_ID, 32'd0, "NODE_ID");
  expect_read(16'h0108, PEER_MASK, "PEER_ENABLE");
  expect_read(16'h010C, LINK_MASK, "LINK_ENABLE");
  expect_read(ADDR_QUANTUM, 32'd8, "QUANTUM");
  expect_read(ADDR_RATE, 32'd512, "RATE");
  expect_read(16'h0118, 32'd64, "BUCKET_DEPTH");
  expect_read(16'h011C, 32'd4096, "LOSS_TIMEOUT");
  expect_read(16'h0120, 32'd4096, "QUIET_TIME");
  expect_read(ADDR_REFRESH_PERIOD, 32'd1024, "REFRESH_PERIOD");
  expect_read(ADDR_STATUS_STEP, 32'd32, "STATUS_STEP");
  for (int s = 0; s < NUM_NODES; s++) expect_read(ADDR_WEIGHT + 16'(4 * s), 32'd1, "WEIGHT");
  read_all("reset values");
endtask

// -----------------------------------------------------------------------------
// Access types: every offset written with random data and its complement,
// each read back, so that every bit is written both ways
// -----------------------------------------------------------------------------
task automatic test_access_types;
  bit [15:0] list[$];
  traffic_on = 1;
  repeat (200) @(posedge clk);
  quiet(4);
  mapped_offsets(list);
  list.shuffle();
  foreach (list[i]) begin
    bit [31:0] value = $urandom;
    write(list[i], value, "random write");
    read(list[i], "read back");
    write(list[i], ~value, "complement write");
    read(list[i], "complement read back");
  end
  check_outputs("after the writes");
  read_all("whole map");
endtask

// -----------------------------------------------------------------------------
// Byte strobes, with counters running
// -----------------------------------------------------------------------------
task automatic test_byte_strobes;
  traffic_on = 1;
  event_percent = 10;
  repeat (600) begin
    bit [15:0] addr = random_offset();
    if ($urandom_range(2) == 0) read(addr, "read");
    else access (1'b1, addr, $urandom, 4'($urandom), "strobed write");
  end
  // Every byte lane of the one full-width field
  for (int lane = 0; lane < 4; lane++) begin
    access (1'b1, 16'h0108, $urandom, 4'(1 << lane), "PEER_ENABLE byte lane");
    read(16'h0108, "PEER_ENABLE after one lane");
    access (1'b1, 16'h0108, $urandom, 4'($urandom), "PEER_ENABLE random lanes");
    read(16'h0108, "PEER_ENABLE after random lanes");
  end
  quiet(4);
  check_outputs("after strobed writes");
  read_all("whole map");
endtask

// -----------------------------------------------------------------------------
// Refused writes at the edges of each rule
// -----------------------------------------------------------------------------
task automatic test_refused_writes;
  write_expect(ADDR_QUANTUM, 32'd3, 4'hF, 1'b1, "QUANTUM 3");
  write_expect(ADDR_QUANTUM, 32'd0, 4'hF, 1'b1, "QUANTUM 0");
  write_expect(ADDR_QUANTUM, 32'd4, 4'hF, 1'b0, "QUANTUM 4");
  write_expect(ADDR_QUANTUM, 32'hFFFF_FF03, 4'h1, 1'b1, "QUANTUM 3 by byte 0");
  write_expect(ADDR_QUANTUM, 32'hFFFF_FF03, 4'hE, 1'b0, "QUANTUM upper bytes only");
  write_expect(ADDR_QUANTUM, 32'd255, 4'hF, 1'b0, "QUANTUM 255");
  expect_read(ADDR_QUANTUM, 32'd255, "QUANTUM after refusals");

  write_expect(ADDR_RATE, 32'd513, 4'hF, 1'b1, "RATE 513");
  write_expect(ADDR_RATE, 32'd1023, 4'hF, 1'b1, "RATE 1023");
  write_expect(ADDR_RATE, 32'd0, 4'hF, 1'b0, "RATE 0");
  write_expect(ADDR_RATE, 32'h0000_0300, 4'h2, 1'b1, "RATE 768 by byte 1");
  write_expect(ADDR_RATE, 32'h0000_0201, 4'h2, 1'b0, "RATE 512 by byte 1");
  write_expect(ADDR_RATE, 32'h0000_0001, 4'h1, 1'b1, "RATE 513 by byte 0");
  write_expect(ADDR_RATE, 32'd384, 4'hF, 1'b0, "RATE 1.5");
  expect_read(ADDR_RATE, 32'd384, "RATE after refusals");

  write_expect(ADDR_REFRESH_PERIOD, 32'd63, 4'hF, 1'b1, "REFRESH_PERIOD 63");
  write_expect(ADDR_REFRESH_PERIOD, 32'd0, 4'hF, 1'b1, "REFRESH_PERIOD 0");
  write_expect(ADDR_REFRESH_PERIOD, 32'd64, 4'hF, 1'b0, "REFRESH_PERIOD 64");
  write_expect(ADDR_REFRESH_PERIOD, 32'h0000_0000, 4'h1, 1'b1, "REFRESH_PERIOD 0 by byte 0");
  write_expect(ADDR_REFRESH_PERIOD, 32'h0000_FFFF, 4'hF, 1'b0, "REFRESH_PERIOD 65535");
  expect_read(ADDR_REFRESH_PERIOD, 32'hFFFF, "REFRESH_PERIOD after refusals");

  write_expect(ADDR_STATUS_STEP, 32'd0, 4'hF, 1'b1, "STATUS_STEP 0");
  write_expect(ADDR_STATUS_STEP, 32'd1, 4'hF, 1'b0, "STATUS_STEP 1");
  write_expect(ADDR_STATUS_STEP, 32'h0000_0100, 4'hF, 1'b0, "STATUS_STEP 256");
  write_expect(ADDR_STATUS_STEP, 32'h0000_0000, 4'h2, 1'b1, "STATUS_STEP 0 by byte 1");
  write_expect(ADDR_STATUS_STEP, 32'h0000_0000, 4'h0, 1'b0, "STATUS_STEP no strobes");
  expect_read(ADDR_STATUS_STEP, 32'h100, "STATUS_STEP after refusals");

  check_outputs("after refusals");
  read_all("whole map");
endtask

// -----------------------------------------------------------------------------
// Node number writable only while the node is disabled
// -----------------------------------------------------------------------------
task automatic test_node_id_lock;
  int node = $urandom_range(NUM_NODES - 1);
  int other = (node + 1) % NUM_NODES;
  write_expect(ADDR_NODE_ID, 32'(node) | 32'hFFFF_FF00, 4'hF, 1'b0, "NODE_ID while disabled");
  expect_read(ADDR_NODE_ID, 32'(node), "NODE_ID");
  write_expect(ADDR_NODE_CONTROL, 32'd1, 4'hF, 1'b0, "enable");
  expect_read(ADDR_STATUS, 32'd2, "STATUS enabled");
  write_expect(ADDR_NODE_ID, 32'(other), 4'hF, 1'b1, "NODE_ID while enabled");
  write_expect(ADDR_NODE_ID, 32'(other), 4'h0, 1'b1, "NODE_ID while enabled, no strobes");
  write_expect(ADDR_NODE_ID, 32'(node), 4'hF, 1'b1, "NODE_ID unchanged while enabled");
  expect_read(ADDR_NODE_ID, 32'(node), "NODE_ID kept");
  if (cfg_node_id !== NODE_W'(node) || cfg_node_enable !== 1'b1)
    fail("node number or enable outputs wrong while enabled");
  write_expect(ADDR_NODE_CONTROL, 32'hFFFF_FFFE, 4'hF, 1'b0, "disable");
  write_expect(ADDR_NODE_ID, 32'(other), 4'hF, 1'b0, "NODE_ID after disable");
  expect_read(ADDR_NODE_ID, 32'(other), "NODE_ID renumbered");
  check_outputs("after renumbering");
endtask

// -----------------------------------------------------------------------------
// Offsets outside the map
// -----------------------------------------------------------------------------
task automatic test_unmapped;
  bit [15:0] holes[$];
  bit [15:0] list [$];
  holes = '{
      16'h000C,
      16'h0030,
      16'h00FC,
      16'h012C,
      16'h01FC,
      16'h0280,
      16'h03FC,
      16'h0400,
      16'h0FFC,
      16'h101C,
      16'h103C,
      16'h13FC,
      16'h1400,
      16'h200C,
      16'h201C,
      16'h2200,
      16'h3014,
      16'h3018,
      16'h301C,
      16'h3100,
      16'h4000,
      16'h8000,
      16'hFFFC
  };
  holes.push_back(ADDR_TX_FLOW_STATE + 16'(4 * FLOW_WORDS));
  holes.push_back(ADDR_WEIGHT + 16'(4 * NUM_NODES));
  holes.push_back(ADDR_RX + 16'(32 * NUM_NODES));
  holes.push_back(ADDR_TX + 16'(16 * NUM_NODES));
  holes.push_back(ADDR_LINK + 16'(32 * NUM_LINKS));
  mapped_offsets(list);
  repeat (40) holes.push_back(list[$urandom_range(list.size()-1)] + 16'($urandom_range(3, 1)));
  traffic_on = 1;
  event_percent = 20;
  repeat (300) @(posedge clk);
  quiet(4);
  foreach (holes[i]) begin
    int kind, index, slot;
    decode(holes[i], kind, index, slot);
    if (kind != KIND_NONE) continue;
    read(holes[i], "unmapped read");
    if (!expect_error) fail("model maps a hole");
    write_expect(holes[i], 32'hFFFF_FFFF, 4'hF, 1'b1, "unmapped write");
    write_expect(holes[i], 32'h0000_0000, 4'hF, 1'b1, "unmapped write of zero");
  end
  check_outputs("after unmapped writes");
  read_all("whole map");
endtask

// -----------------------------------------------------------------------------
// Status inputs
// -----------------------------------------------------------------------------
task automatic test_status_inputs;
  bit [15:0] status_words[$];
  status_words = '{ADDR_STATUS, ADDR_LINK_UP, ADDR_RX_FLOW_UP};
  for (int w = 0; w < FLOW_WORDS; w++) status_words.push_back(ADDR_TX_FLOW_STATE + 16'(4 * w));
  status_on = 1;
  repeat (400) begin
    if ($urandom_range(9) == 0) write(ADDR_NODE_CONTROL, 32'($urandom_range(1)), "enable");
    read(status_words[$urandom_range(status_words.size()-1)], "status");
  end
  // Steady inputs against values written here
  status_on = 0;
  @(negedge clk);
  node_active = 1'b1;
  link_up = LINK_MASK[NUM_LINKS-1:0];
  rx_flow_up = '0;
  rx_flow_up[NUM_NODES-1] = 1'b1;
  tx_flow_state = '0;
  tx_flow_state[1:0] = 2'd3;
  repeat (4) @(posedge clk);
  write(ADDR_NODE_CONTROL, 32'd0, "disable");
  expect_read(ADDR_STATUS, 32'd1, "STATUS active only");
  expect_read(ADDR_LINK_UP, LINK_MASK, "LINK_UP");
  expect_read(ADDR_RX_FLOW_UP, 32'd1 << (NUM_NODES - 1), "RX_FLOW_UP");
  expect_read(ADDR_TX_FLOW_STATE, 32'd3, "TX_FLOW_STATE of node 0");
endtask

// -----------------------------------------------------------------------------
// Counters
// -----------------------------------------------------------------------------
task automatic test_counters;
  traffic_on = 1;
  event_percent = 50;
  repeat (3000) @(posedge clk);
  quiet(4);
  read_counters("after traffic");
  traffic_on = 1;
  event_percent = 90;
  repeat (1000) @(posedge clk);
  quiet(4);
  read_counters("after a second burst");
endtask

// Two drops and a STATUS of one source, two cells of one destination and
// full flushes, all in one cycle
task automatic test_counter_collisions;
  force_collisions = 1;
  source_span = 2;
  source_base = $urandom_range(NUM_NODES - 2);
  event_percent = 100;
  traffic_on = 1;
  repeat (1500) @(posedge clk);
  quiet(4);
  read_counters("after colliding events");
  event_percent = 70;
  traffic_on = 1;
  repeat (300) read(random_counter(), "read while colliding");
  quiet(4);
  read_counters("after colliding reads");
endtask

// Counters set near the top wrap through zero
task automatic test_counter_wrap;
  bit [31:0] start = 32'hFFFF_FFF0;
  int node = WRAP_NODE;
  quiet(4);
  // The deposits are not steps of the counters, so their checks are paused
  $assertoff(0, dut.u_counters);
  @(negedge clk);
  dut.u_counters.g_source[WRAP_NODE].g_slot[5].g_count.u_counter.count_reg = start;
  dut.u_counters.g_source[WRAP_NODE].g_slot[6].g_count.u_counter.count_reg = start;
  dut.u_counters.g_destination[WRAP_NODE].g_slot[1].g_count.u_counter.count_reg = start;
  dut.u_counters.g_link[0].g_slot[0].g_count.u_counter.count_reg = start;
  rx_total[node][5] = start;
  rx_total[node][6] = start;
  tx_total[node][1] = start;
  link_total[0][0] = start;
  repeat (2) @(posedge clk);
  $asserton(0, dut.u_counters);
  force_collisions = 1;
  source_span = 1;
  source_base = node;
  event_percent = 100;
  traffic_on = 1;
  repeat (40) @(posedge clk);
  quiet(4);
  read(ADDR_RX + 16'(32 * node + 20), "flow-down drops through the top");
  read(ADDR_RX + 16'(32 * node + 24), "restart drops through the top");
  read(ADDR_TX + 16'(16 * node + 4), "no-credit cells through the top");
  read(ADDR_LINK, "link words through the top");
  if (rx_total[node][5] >= start || tx_total[node][1] >= start)
    fail("the wrap test did not pass the top");
  read_counters("all counters");
endtask

task automatic test_reads_in_traffic;
  traffic_on = 1;
  repeat (400) begin
    event_percent = $urandom_range(100);
    read(random_counter(), "counter read in traffic");
  end
  quiet(4);
  read_counters("after traffic");
endtask

task automatic test_clears_in_traffic;
  traffic_on = 1;
  event_percent = 60;
  repeat (400) begin
    bit [15:0] addr = random_counter();
    case ($urandom_range(
        3
    ))
      0: read(addr, "counter read");
      1: access (1'b1, addr, $urandom, 4'($urandom), "counter clear with random strobes");
      default: begin
        write(addr, $urandom, "counter clear");
        read(addr, "counter after its clear");
      end
    endcase
  end
  quiet(4);
  read_counters("after clears");
endtask

// -----------------------------------------------------------------------------
// Sticky errors
// -----------------------------------------------------------------------------
task automatic test_sticky_errors;
  int node = $urandom_range(NUM_NODES - 1);
  expect_read(ADDR_ERROR, 32'd0, "ERROR at reset");
  pulse(0, node, `ICK_FAB_DROP_WINDOW);
  repeat (2) @(posedge clk);
  expect_read(ADDR_ERROR, 32'd1, "OUT_OF_WINDOW set");
  write_expect(ADDR_ERROR, 32'd6, 4'hF, 1'b0, "clear the other flags");
  expect_read(ADDR_ERROR, 32'd1, "OUT_OF_WINDOW kept");
  write_expect(ADDR_ERROR, 32'd1, 4'h0, 1'b0, "clear without strobes");
  expect_read(ADDR_ERROR, 32'd1, "OUT_OF_WINDOW kept without strobes");
  write_expect(ADDR_ERROR, 32'd1, 4'h1, 1'b0, "clear OUT_OF_WINDOW");
  expect_read(ADDR_ERROR, 32'd0, "OUT_OF_WINDOW cleared");
  pulse(1, node, `ICK_FAB_TX_NO_CREDIT);
  pulse(0, node, `ICK_FAB_DROP_STALE);
  pulse(1, node, `ICK_FAB_TX_FLOW_DOWN);
  repeat (2) @(posedge clk);
  expect_read(ADDR_ERROR, 32'd2, "NO_CREDIT set");
  pulse(2, $urandom_range(NUM_LINKS - 1), 0);
  repeat (2) @(posedge clk);
  expect_read(ADDR_ERROR, 32'd6, "LINK_DISCARDED set");
  write_expect(ADDR_ERROR, 32'hFFFF_FFFF, 4'hF, 1'b0, "clear all");
  expect_read(ADDR_ERROR, 32'd0, "all cleared");
  read_counters("counters of the pulses");

  // Events around the clearing writes
  traffic_on = 1;
  repeat (300) begin
    event_percent = $urandom_range(2) == 0 ? 1 : $urandom_range(30);
    if ($urandom_range(1)) read(ADDR_ERROR, "ERROR in traffic");
    else access (1'b1, ADDR_ERROR, $urandom, 4'($urandom), "ERROR clear in traffic");
  end
  quiet(4);
  read(ADDR_ERROR, "ERROR after traffic");
endtask

// -----------------------------------------------------------------------------
// Core reset alone, in traffic
// -----------------------------------------------------------------------------
task automatic test_core_reset_traffic;
  write(ADDR_QUANTUM, 32'd16, "QUANTUM");
  write(ADDR_NODE_CONTROL, 32'd1, "enable");
  write(ADDR_WEIGHT + 16'd4, 32'd9, "WEIGHT[1]");
  access (1'b1, ADDR_ERROR, 32'd0, 4'hF, "no clear");
  traffic_on = 1;
  status_on  = 1;
  repeat (500) @(posedge clk);
  repeat (3) begin
    core_reset($urandom_range(12, 4));
    repeat ($urandom_range(1, 300)) @(posedge clk);
    expect_read(ADDR_QUANTUM, 32'd8, "QUANTUM back to reset");
    expect_read(ADDR_NODE_CONTROL, 32'd0, "node disabled by the reset");
    repeat (50) read(random_offset(), "read after the reset in traffic");
    write(ADDR_QUANTUM, 32'd16, "QUANTUM again");
  end
  quiet(4);
  check_outputs("after core resets");
  read_all("whole map");
endtask

// -----------------------------------------------------------------------------
// Core reset during a transfer
// -----------------------------------------------------------------------------
task automatic test_core_reset_access;
  traffic_on = 1;
  event_percent = 30;

  // Reset in the cycle after the served one, so no response is up yet
  repeat (6) begin
    bit [15:0] addr = ($urandom_range(1)) ? ADDR_QUANTUM : random_counter();
    fork
      access (1'b1, addr, 32'd12, 4'hF, "write cut by a core reset");
      begin
        @(posedge clk iff served_strobe);
        rst_n <= 1'b0;
        repeat (6) @(posedge clk);
        rst_n <= 1'b1;
      end
    join
    if (!expect_error) fail("a transfer cut by a core reset completed without PSLVERR");
    expect_read(ADDR_QUANTUM, 32'd8, "QUANTUM after the cut write");
    read(addr, "the target of the cut write");
  end

  // Accesses that meet the reset at every point of the crossing
  repeat (60) begin
    bit [15:0] addr = random_address();
    bit is_write = $urandom_range(1);
    fork
      access (is_write, addr, $urandom, 4'($urandom), "access around a core reset");
      begin
        repeat ($urandom_range(14)) @(posedge clk);
        core_reset($urandom_range(8, 4));
      end
    join
    repeat ($urandom_range(4)) @(posedge pclk);
  end

  // Whole transfers while the core is held in reset
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (4) @(posedge clk);
  write_expect(ADDR_QUANTUM, 32'd20, 4'hF, 1'b1, "write in reset");
  read(ADDR_ID, "read in reset");
  if (!expect_error) fail("a read in reset completed without PSLVERR");
  rst_n <= 1'b1;
  repeat (4) @(posedge clk);
  expect_read(ADDR_QUANTUM, 32'd8, "QUANTUM after the write in reset");
  quiet(4);
  check_outputs("after the cut transfers");
  read_all("whole map");
endtask

// -----------------------------------------------------------------------------
// APB reset during a transfer
// -----------------------------------------------------------------------------
task automatic test_apb_reset_access;
  bit [31:0] rdata;
  bit error;
  bit abandoned;
  traffic_on = 1;
  event_percent = 40;
  repeat (40) begin
    bit [15:0] addr = ($urandom_range(2) == 0) ? random_counter() : random_offset();
    bit is_write = $urandom_range(1);
    int served_before = served_count;
    fork
      apb_access(is_write, addr, $urandom, 4'hF, rdata, error, abandoned);
      begin
        repeat ($urandom_range(12)) @(negedge pclk);
        presetn <= 1'b0;
        repeat ($urandom_range(8, 4)) @(posedge pclk);
        presetn <= 1'b1;
      end
    join
    if (!abandoned && (error !== expect_error || rdata !== expect_data))
      fail($sformatf("transfer that finished before the APB reset: 0x%04h", addr));
    if (served_count > served_before + 1) fail("an abandoned transfer was served twice");
    repeat (20) @(posedge pclk);
    read(addr, "target after the APB reset");
  end
  quiet(4);
  check_outputs("after APB resets");
  read_all("whole map, core untouched");
endtask

// -----------------------------------------------------------------------------
// The first access after each reset
// -----------------------------------------------------------------------------
task automatic test_first_access;
  bit [31:0] rdata;
  bit error;
  bit abandoned;
  traffic_on = 1;
  repeat (4) begin
    write(ADDR_QUANTUM, 32'd40, "QUANTUM before the core reset");
    core_reset(6);
    apb_access(1'b0, ADDR_QUANTUM, 32'd0, 4'd0, rdata, error, abandoned);
    if (error || rdata !== 32'd8) fail("first read after the core reset");
    if (error !== expect_error || rdata !== expect_data) fail("model differs after core reset");
    apb_access(1'b1, ADDR_QUANTUM, 32'd5, 4'hF, rdata, error, abandoned);
    if (error) fail("first write after the core reset");

    @(negedge pclk);
    presetn = 1'b0;
    repeat (6) @(negedge pclk);
    presetn = 1'b1;
    apb_access(1'b0, ADDR_QUANTUM, 32'd0, 4'd0, rdata, error, abandoned);
    if (abandoned || error || rdata !== 32'd5) fail("first read after the APB reset");
    presetn = 1'b0;
    repeat (6) @(negedge pclk);
    presetn = 1'b1;
    apb_access(1'b1, ADDR_QUANTUM, 32'd7, 4'hF, rdata, error, abandoned);
    if (abandoned || error) fail("first write after the APB reset");
    expect_read(ADDR_QUANTUM, 32'd7, "QUANTUM written first after the APB reset");
  end
  quiet(4);
  read_all("whole map");
endtask

// -----------------------------------------------------------------------------
// APB reset at the edge after a transfer starts
// -----------------------------------------------------------------------------
// The abandoned transfer counts as passed to the core when the core serves
// it. A write passed on must then be performed whole, and one that was not
// must leave every register as it was.
bit victim_armed = 0;

function automatic [31:0] watched_value(input [15:0] addr);
  int kind, index, slot;
  decode(addr, kind, index, slot);
  if (kind == KIND_WEIGHT) return {24'd0, weight_model[index]};
  return config_model[index];
endfunction

function automatic [31:0] watched_mask(input [15:0] addr);
  int kind, index, slot;
  decode(addr, kind, index, slot);
  if (kind == KIND_WEIGHT) return 32'hFF;
  return config_mask[index];
endfunction

task automatic test_apb_reset_after_req;
  bit [15:0] watched[$] = '{
      ADDR_NODE_CONTROL + 16'h8,
      ADDR_NODE_CONTROL + 16'hC,
      ADDR_NODE_CONTROL + 16'h18,
      ADDR_NODE_CONTROL + 16'h1C,
      ADDR_NODE_CONTROL + 16'h20,
      ADDR_WEIGHT,
      ADDR_WEIGHT + 16'hC,
      16'(ADDR_WEIGHT + 4 * WRAP_NODE)
  };
  int taken_writes = 0;
  int kept_writes = 0;
  traffic_on = 1;
  event_percent = 30;
  foreach (watched[i]) write(watched[i], $urandom, "watched register set up");

  for (int round = 0; round < 40; round++) begin
    bit is_write = (round % 4 != 3);
    bit [15:0] target = watched[$urandom_range(watched.size()-1)];
    bit [15:0] other = watched[$urandom_range(watched.size()-1)];
    bit [3:0] strb = (round % 3 == 0) ? 4'hF : {3'($urandom), 1'b1};
    bit [31:0] lanes = strobe_mask(strb);
    bit [31:0] mask = watched_mask(target);
    bit [31:0] data = $urandom;
    bit [31:0] old_value;
    bit [31:0] new_value;
    bit [31:0] first_data;
    bit first_error;
    bit first_abandoned;
    bit [31:0] other_data = $urandom;
    bit taken = 0;
    bit decided = 0;
    bit abandoned = 0;

    fork
      begin
        bit [31:0] unused;
        bit error;
        repeat ($urandom_range(
            3, 1
        )) begin
          bit [15:0] addr = watched[$urandom_range(watched.size()-1)];
          case ($urandom_range(
              2
          ))
            0:       read(random_offset(), "read between the APB resets");
            1:       read(addr, "watched read between the APB resets");
            default: write(addr, $urandom, "write between the APB resets");
          endcase
        end
        old_value = watched_value(target);
        new_value = ((old_value & ~lanes) | (data & lanes)) & mask;
        if (new_value == old_value) begin
          data = ~data;
          new_value = ((old_value & ~lanes) | (data & lanes)) & mask;
        end
        victim_armed = 1;
        apb_access(is_write, target, data, strb, unused, error, abandoned);
        victim_armed = 0;
      end

      // presetn is low at the first edge after the one that raised req
      begin
        wait (victim_armed && dut.apb_req === 1'b1);
        @(negedge pclk);
        presetn = 1'b0;
        repeat ($urandom_range(7, 4)) @(posedge pclk);

        // The model gives a serve to the request the master issued last, so
        // presetn is held until the abandoned request has been served or can
        // no longer be
        wait (decided);
        @(posedge pclk);
        presetn <= 1'b1;

        // Access set up in the first cycle after the reset
        if (round % 2 == 0)
          apb_access(1'b0, target, 32'd0, 4'd0, first_data, first_error, first_abandoned);
        else apb_access(1'b1, other, other_data, 4'hF, first_data, first_error, first_abandoned);
        if (first_abandoned || first_error !== expect_error || first_data !== expect_data)
          fail($sformatf(
               "first access after the APB reset: model expects %0s 0x%08h, seen %0s 0x%08h",
               expect_error ? "PSLVERR" : "OKAY",
               expect_data,
               first_error ? "PSLVERR" : "OKAY",
               first_data
               ));
      end

      begin
        wait (victim_armed && dut.apb_req === 1'b1);
        repeat (8) begin
          @(posedge clk);
          if (served_strobe) taken = 1;
        end
        decided = 1;
      end
    join

    if (!abandoned) fail("transfer completed through the APB reset");
    if (is_write && taken) taken_writes++;
    else if (is_write) kept_writes++;
    if (round % 2 == 0 && first_data !== ((is_write && taken) ? new_value : old_value))
      fail($sformatf(
           "%s 0x%04h %s: first read after the APB reset 0x%08h, old 0x%08h, new 0x%08h",
           is_write ? "write" : "read",
           target,
           taken ? "served by the core" : "not served",
           first_data,
           old_value,
           new_value
           ));
    foreach (watched[i])
    read(watched[i], $sformatf(
         "round %0d, %s 0x%04h %s",
         round,
         is_write ? "write" : "read",
         target,
         taken ? "served by the core" : "not served"
         ));
  end

  quiet(4);
  check_outputs("after the APB resets");
  read_all("whole map after the APB resets");
  $display("%0d abandoned writes served by the core, %0d not served", taken_writes, kept_writes);
  if (taken_writes == 0) fail("no abandoned write reached the core");
endtask

// -----------------------------------------------------------------------------
// Core reset just after the core answers a read
// -----------------------------------------------------------------------------
// The APB side samples the answer one pclk cycle after it sees the
// acknowledge, so the core reset is placed from the edge after the answer to
// a few edges later. The read must end with PSLVERR and zero data, or with the
// value written before.
task automatic test_core_reset_answered;
  int completed = 0;
  int errored = 0;
  for (int round = 0; round < 40; round++) begin
    bit [31:0] value = 32'($urandom_range(255, 4));
    bit [31:0] rdata;
    bit error;
    bit abandoned;
    int delay = round % 4;
    write(ADDR_QUANTUM, value, "QUANTUM before the core reset");
    fork
      apb_access(1'b0, ADDR_QUANTUM, 32'd0, 4'd0, rdata, error, abandoned);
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
      if (rdata !== 0) fail($sformatf("read ended with PSLVERR and data 0x%08h", rdata));
    end else begin
      completed++;
      if (rdata !== value)
        fail($sformatf(
             "read answered %0d core cycles before the core reset returned 0x%08h, wrote 0x%08h",
             delay,
             rdata,
             value
             ));
    end
    repeat (4) @(posedge pclk);
  end
  $display("%0d reads completed, %0d ended with PSLVERR", completed, errored);
endtask

// -----------------------------------------------------------------------------
// Everything at once
// -----------------------------------------------------------------------------
task automatic test_random_mix;
  bit [31:0] rdata;
  bit error;
  bit abandoned;
  status_on = 1;
  repeat (1200) begin
    traffic_on = ($urandom_range(9) != 0);
    event_percent = $urandom_range(100);
    force_collisions = ($urandom_range(7) == 0);
    source_span = force_collisions ? 1 : NUM_NODES;
    source_base = 0;
    case ($urandom_range(
        39
    ))
      0: core_reset($urandom_range(8, 4));
      1: begin
        fork
          apb_access(1'b1, random_offset(), $urandom, 4'($urandom), rdata, error, abandoned);
          begin
            repeat ($urandom_range(10)) @(negedge pclk);
            presetn <= 1'b0;
            repeat (4) @(posedge pclk);
            presetn <= 1'b1;
          end
        join
        repeat (20) @(posedge pclk);
      end
      default: begin
        access ($urandom_range(1), random_address(), $urandom, 4'($urandom), "random access");
      end
    endcase
  end
  quiet(4);
  check_outputs("after the mix");
  read_all("whole map");
endtask
