// =============================================================================
// tb_registers.sv : unit testbench of the registers and APB4 port
// =============================================================================
`timescale 1ns / 1ps
`include "ick_defs.vh"

module tb_registers #(
    parameter NUM_PORTS   = 16,
    parameter NUM_CLASSES = 8,
    parameter NUM_CELLS   = 32768
);

  // ---------------------------------------------------------------------------
  // Sizes, written from the specification
  // ---------------------------------------------------------------------------
  localparam L = 2;
  localparam NUM_PRIOS = NUM_CLASSES;
  localparam NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam NUM_GROUPS = NUM_PORTS * NUM_PRIOS;
  localparam CLASS_W = $clog2(NUM_CLASSES);
  localparam COUNT_W = $clog2(NUM_CELLS) + 1;
  localparam DCOUNT_W = $clog2(NUM_CELLS) + 1;
  localparam CAUSE_W = 4;
  localparam NUM_CAUSES = 8;
  localparam PAUSE_WORDS = (NUM_GROUPS + 31) / 32;
  localparam [31:0] COUNT_MASK = (32'd1 << COUNT_W) - 1;
  localparam [31:0] DCOUNT_MASK = (32'd1 << DCOUNT_W) - 1;
  localparam [31:0] PRIO_MASK = (32'd1 << NUM_PRIOS) - 1;
  localparam [31:0] PORT_MASK = (NUM_PORTS == 32) ? 32'hFFFFFFFF : ((32'd1 << NUM_PORTS) - 1);
  localparam COMMIT_LIMIT = NUM_QUEUES + 16;

  // Access kinds of the register map
  localparam KIND_NONE = 0;
  localparam KIND_RO = 1;
  localparam KIND_WO = 2;
  localparam KIND_RW = 3;
  localparam KIND_RW1C = 4;
  localparam KIND_COUNTER = 5;
  localparam KIND_MARK = 6;
  localparam KIND_OBSERVE = 7;

  // ---------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------
  reg pclk = 1'b0;
  reg clk = 1'b0;
  reg presetn = 1'b0;
  reg rst_n = 1'b0;
  reg others_done = 1'b1;

  // The APB clock may be as fast as the core clock, never faster. Its first
  // rising edge can be moved against the core clock's.
  realtime pclk_half = 3.65ns;
  realtime pclk_phase = 0ns;

  initial begin
    real value_ns;
    if ($value$plusargs("PCLK_HALF_NS=%f", value_ns)) pclk_half = value_ns * 1ns;
    if ($value$plusargs("PCLK_PHASE_NS=%f", value_ns)) pclk_phase = value_ns * 1ns;
    $display("APB clock half period %0.2f ns, phase %0.2f ns", pclk_half / 1ns, pclk_phase / 1ns);
    #(pclk_phase);
    forever #(pclk_half) pclk = ~pclk;
  end

  always #1.25 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  reg                            psel = 1'b0;
  reg                            penable = 1'b0;
  reg                            pwrite = 1'b0;
  reg  [                   15:0] paddr = 16'd0;
  reg  [                   31:0] pwdata = 32'd0;
  reg  [                    3:0] pstrb = 4'd0;
  reg  [                    2:0] pprot = 3'd0;
  wire [                   31:0] prdata;
  wire                           pready;
  wire                           pslverr;

  wire                           reg_init_done;
  wire                           units_init_done = reg_init_done && others_done;

  wire [       NUM_QUEUES*3-1:0] cfg_policy;
  wire [       NUM_QUEUES*3-1:0] cfg_alpha;
  wire [ NUM_QUEUES*COUNT_W-1:0] cfg_min;
  wire [ NUM_QUEUES*COUNT_W-1:0] cfg_max;
  wire [            COUNT_W-1:0] cfg_shared_size;
  wire [           DCOUNT_W-1:0] cfg_desc_reserve;
  wire [          NUM_PRIOS-1:0] cfg_lossless;
  wire [  NUM_PRIOS*COUNT_W-1:0] cfg_group_limit;
  wire [  NUM_PRIOS*COUNT_W-1:0] cfg_headroom_limit;
  wire [  NUM_PRIOS*COUNT_W-1:0] cfg_xoff;
  wire [  NUM_PRIOS*COUNT_W-1:0] cfg_xon;
  wire [            COUNT_W-1:0] cfg_headroom_size;
  wire [            COUNT_W-1:0] cfg_shared_xoff_margin;
  wire [            COUNT_W-1:0] cfg_shared_xon_margin;
  wire [           DCOUNT_W-1:0] cfg_desc_xoff_margin;
  wire [           DCOUNT_W-1:0] cfg_desc_xon_margin;
  wire [       NUM_QUEUES*3-1:0] cfg_level;
  wire [       NUM_QUEUES*8-1:0] cfg_quantum;
  wire [        NUM_PORTS*8-1:0] cfg_credit_limit;

  reg  [                  L-1:0] drop_valid = '0;
  reg  [                  L-1:0] drop_invalid = '0;
  reg  [          L*CLASS_W-1:0] drop_class = '0;
  reg  [L*NUM_PORTS*CAUSE_W-1:0] drop_cause = '0;
  reg  [ NUM_QUEUES*COUNT_W-1:0] obs_queue_count = '0;
  reg  [            COUNT_W-1:0] obs_shared_used = '0;
  reg  [            COUNT_W-1:0] obs_buffer_used = '0;
  reg  [           DCOUNT_W-1:0] obs_desc_used = '0;
  reg  [            COUNT_W-1:0] obs_headroom_used = '0;
  reg  [ NUM_GROUPS*COUNT_W-1:0] obs_group_shared = '0;
  reg  [ NUM_GROUPS*COUNT_W-1:0] obs_group_headroom = '0;
  reg  [            COUNT_W-1:0] obs_free_cells = NUM_CELLS;
  reg  [         NUM_GROUPS-1:0] pause_state = '0;
  reg  [          NUM_PORTS-1:0] err_credit_overflow = '0;

  ick_registers #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES),
      .NUM_CELLS  (NUM_CELLS)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pclk                  (pclk),
      .presetn               (presetn),
      .s_apb_psel            (psel),
      .s_apb_penable         (penable),
      .s_apb_pwrite          (pwrite),
      .s_apb_paddr           (paddr),
      .s_apb_pwdata          (pwdata),
      .s_apb_pstrb           (pstrb),
      .s_apb_pprot           (pprot),
      .s_apb_prdata          (prdata),
      .s_apb_pready          (pready),
      .s_apb_pslverr         (pslverr),
      .units_init_done       (units_init_done),
      .init_done             (reg_init_done),
      .cfg_policy            (cfg_policy),
      .cfg_alpha             (cfg_alpha),
      .cfg_min               (cfg_min),
      .cfg_max               (cfg_max),
      .cfg_shared_size       (cfg_shared_size),
      .cfg_desc_reserve      (cfg_desc_reserve),
      .cfg_lossless          (cfg_lossless),
      .cfg_group_limit       (cfg_group_limit),
      .cfg_headroom_limit    (cfg_headroom_limit),
      .cfg_xoff              (cfg_xoff),
      .cfg_xon               (cfg_xon),
      .cfg_headroom_size     (cfg_headroom_size),
      .cfg_shared_xoff_margin(cfg_shared_xoff_margin),
      .cfg_shared_xon_margin (cfg_shared_xon_margin),
      .cfg_desc_xoff_margin  (cfg_desc_xoff_margin),
      .cfg_desc_xon_margin   (cfg_desc_xon_margin),
      .cfg_level             (cfg_level),
      .cfg_quantum           (cfg_quantum),
      .cfg_credit_limit      (cfg_credit_limit),
      .drop_valid            (drop_valid),
      .drop_invalid          (drop_invalid),
      .drop_class            (drop_class),
      .drop_cause            (drop_cause),
      .obs_queue_count       (obs_queue_count),
      .obs_shared_used       (obs_shared_used),
      .obs_buffer_used       (obs_buffer_used),
      .obs_desc_used         (obs_desc_used),
      .obs_headroom_used     (obs_headroom_used),
      .obs_group_shared      (obs_group_shared),
      .obs_group_headroom    (obs_group_headroom),
      .obs_free_cells        (obs_free_cells),
      .pause_state           (pause_state),
      .err_credit_overflow   (err_credit_overflow)
  );

  // ---------------------------------------------------------------------------
  // Test control and watchdog
  // ---------------------------------------------------------------------------
  string test_name;
  int errors = 0;
  int unsigned watchdog_limit = 2000000;
  int unsigned core_cycles = 0;

  always @(posedge clk) begin
    core_cycles <= core_cycles + 1;
    if (core_cycles > watchdog_limit) $fatal(1, "watchdog: %0d core cycles", core_cycles);
  end

  bit trace_on;
  initial trace_on = $test$plusargs("TRACE");

  always @(posedge pclk) begin
    if (trace_on && core_cycles < 3000)
      $display(
          "%0t apb psel %0b pen %0b rdy %0b state %0d req %0b ack_sync %0b active_sync %0b core %0d ack %0b act %0b req_sync %0b",
          $time,
          psel,
          penable,
          pready,
          dut.u_apb_slave.state_reg,
          dut.apb_req,
          dut.u_apb_slave.ack_sync,
          dut.u_apb_slave.active_sync,
          dut.state_reg,
          dut.ack_reg,
          dut.active_reg,
          dut.req_sync
      );
  end

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  bit last_abandoned;

  // Drives on the falling edge and samples mid-cycle, so the master never
  // races the slave's registers. Returns with last_abandoned set when presetn
  // falls before PREADY.
  task automatic apb_access(input bit write, input [15:0] addr, input [31:0] wdata,
                            input [3:0] strb, output [31:0] rdata, output bit error);
    int waits = 0;
    @(negedge pclk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? strb : 4'd0;
    pprot = 3'($urandom);
    @(negedge pclk);
    penable = 1'b1;
    last_abandoned = 1'b0;
    forever begin
      if (!presetn) begin
        last_abandoned = 1'b1;
        break;
      end
      if (pready) break;
      @(negedge pclk);
      waits++;
      if (waits > 20000) $fatal(1, "APB access to 0x%04h never completed", addr);
    end
    rdata = prdata;
    error = pslverr;
    if (!last_abandoned) @(negedge pclk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_read(input [15:0] addr, output [31:0] data, output bit error);
    apb_access(1'b0, addr, 32'd0, 4'd0, data, error);
  endtask

  task automatic apb_write(input [15:0] addr, input [31:0] data, output bit error);
    bit [31:0] unused;
    apb_access(1'b1, addr, data, 4'hF, unused, error);
  endtask

  task automatic expect_read(input [15:0] addr, input [31:0] expected, input string what);
    bit [31:0] data;
    bit error;
    apb_read(addr, data, error);
    if (error) fail($sformatf("%s: read of 0x%04h: PSLVERR", what, addr));
    else if (data !== expected)
      fail($sformatf("%s: read of 0x%04h: expected 0x%08h, seen 0x%08h", what, addr, expected, data
           ));
  endtask

  task automatic must_write(input [15:0] addr, input [31:0] data);
    bit error;
    apb_write(addr, data, error);
    if (error) fail($sformatf("write of 0x%04h: PSLVERR", addr));
  endtask

  // ---------------------------------------------------------------------------
  // Register map, written from the specification
  // ---------------------------------------------------------------------------
  function automatic void map_entry(input [15:0] addr, output int kind, output [31:0] reset_value,
                                    output [31:0] mask);
    int unsigned index;
    kind = KIND_NONE;
    reset_value = 0;
    mask = 0;
    if (addr[1:0] != 0) return;
    case (addr)
      16'h0000: begin
        kind = KIND_RO;
        reset_value = 32'h49434B01;
      end
      16'h0004: begin
        kind = KIND_RO;
        reset_value = 32'h1;
      end
      16'h0008: kind = KIND_WO;
      16'h000C: begin
        kind = KIND_RW1C;
        mask = 32'h3;
      end
      16'h0010: begin
        kind = KIND_RW1C;
        mask = PORT_MASK;
      end
      16'h0020, 16'h0024, 16'h0028, 16'h002C, 16'h0030: kind = KIND_OBSERVE;
      16'h0034: kind = KIND_COUNTER;
      16'h0040, 16'h0044, 16'h0048, 16'h004C: kind = KIND_MARK;
      16'h0100, 16'h0104, 16'h0110, 16'h0114: begin
        kind = KIND_RW;
        mask = COUNT_MASK;
        reset_value = (addr == 16'h0100) ? NUM_CELLS : 0;
      end
      16'h0108, 16'h0118, 16'h011C: begin
        kind = KIND_RW;
        mask = DCOUNT_MASK;
      end
      16'h010C: begin
        kind = KIND_RW;
        mask = PRIO_MASK;
      end
      default: begin
        if (addr >= 16'h0200 && addr < 16'h0200 + 16'h10 * NUM_PRIOS) begin
          kind = KIND_RW;
          mask = COUNT_MASK;
          reset_value = (addr[3:2] == 2'd1) ? 0 : NUM_CELLS;
        end else if (addr >= 16'h0300 && addr < 16'h0300 + 4 * NUM_PORTS) begin
          kind = KIND_RW;
          mask = 32'hFF;
          reset_value = 32;
        end else if (addr >= 16'h1000 && addr < 16'h1000 + 16'h10 * NUM_QUEUES) begin
          kind = KIND_RW;
          case (addr[3:2])
            2'd0: begin
              mask = 32'h77;
              reset_value = 32'h20;
            end
            2'd1: mask = COUNT_MASK;
            2'd2: begin
              mask = COUNT_MASK;
              reset_value = NUM_CELLS;
            end
            default: begin
              mask = 32'hFF07;
              reset_value = 32'h4000;
            end
          endcase
        end else if (addr >= 16'h2000 && addr < 16'h2000 + 4 * NUM_QUEUES) begin
          kind = KIND_OBSERVE;
        end else if (addr >= 16'h2400 && addr < 16'h2400 + 4 * NUM_QUEUES) begin
          kind = KIND_MARK;
        end else if (addr >= 16'h2800 && addr < 16'h2800 + 4 * NUM_GROUPS) begin
          kind = KIND_MARK;
        end else if (addr >= 16'h2C00 && addr < 16'h2C00 + 4 * PAUSE_WORDS) begin
          kind = KIND_OBSERVE;
        end else if (addr >= 16'h4000 && addr < 16'h4000 + 16'h40 * NUM_QUEUES) begin
          index = (addr - 16'h4000) / 4;
          if ((index % 16 != 0) && (index % 16 <= NUM_CAUSES)) kind = KIND_COUNTER;
        end
      end
    endcase
  endfunction

  // Every mapped offset, in map order
  function automatic void all_offsets(ref bit [15:0] list[$]);
    int kind;
    bit [31:0] reset_value;
    bit [31:0] mask;
    list.delete();
    for (int addr = 0; addr < 16'h6000; addr += 4) begin
      map_entry(16'(addr), kind, reset_value, mask);
      if (kind != KIND_NONE) list.push_back(16'(addr));
    end
  endfunction

  // Value of an observed input as the map places it
  function automatic [31:0] observed_value(input [15:0] addr);
    case (addr)
      16'h0020: return 32'(obs_free_cells);
      16'h0024: return 32'(obs_buffer_used);
      16'h0028: return 32'(obs_shared_used);
      16'h002C: return 32'(obs_headroom_used);
      16'h0030: return 32'(obs_desc_used);
      default: begin
        if (addr >= 16'h2C00) return pause_state[(addr-16'h2C00)*8+:32];
        return 32'(obs_queue_count[((addr-16'h2000)/4)*COUNT_W+:COUNT_W]);
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  task automatic wait_init;
    int cycles = 0;
    while (!units_init_done) begin
      @(posedge clk);
      cycles++;
      if (cycles > NUM_CELLS / 2 + 64) fail("initialization longer than the specification allows");
    end
  endtask

  task automatic reset_all;
    rst_n   <= 1'b0;
    presetn <= 1'b0;
    repeat (8) @(posedge pclk);
    presetn <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    wait_init();
    repeat (2) @(posedge pclk);
  endtask

  task automatic core_reset(input int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Drop event stream and its model
  // ---------------------------------------------------------------------------
  bit traffic_on = 0;
  bit traffic_was_on = 0;
  int unsigned drop_percent = 50;
  int unsigned drop_model[NUM_QUEUES][NUM_CAUSES+1];
  int unsigned invalid_model = 0;
  bit invalid_seen_model = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (drop_model[q, c]) drop_model[q][c] = 0;
      invalid_model = 0;
    end else begin
      for (int lane = 0; lane < L; lane++) begin
        if (drop_valid[lane]) begin
          automatic int cls = drop_class[lane*CLASS_W+:CLASS_W];
          if (drop_invalid[lane]) invalid_model++;
          for (int port = 0; port < NUM_PORTS; port++) begin
            automatic int cause = drop_cause[(lane*NUM_PORTS+port)*CAUSE_W+:CAUSE_W];
            if (cause != 0) drop_model[port*NUM_CLASSES+cls][cause]++;
          end
        end
      end
    end
    if (traffic_on) begin
      for (int lane = 0; lane < L; lane++) begin
        automatic bit invalid = ($urandom_range(99) < 5);
        drop_valid[lane] <= ($urandom_range(99) < 90);
        drop_invalid[lane] <= invalid;
        drop_class[lane*CLASS_W+:CLASS_W] <= CLASS_W'($urandom);
        for (int port = 0; port < NUM_PORTS; port++) begin
          drop_cause[(lane*NUM_PORTS+port)*CAUSE_W+:CAUSE_W] <= invalid ?
              4'd1 : ($urandom_range(99) < drop_percent) ? 4'($urandom_range(NUM_CAUSES, 1)) : 4'd0;
        end
      end
    end else if (traffic_was_on) begin
      drop_valid   <= '0;
      drop_invalid <= '0;
    end
    traffic_was_on = traffic_on;
  end

  // ---------------------------------------------------------------------------
  // Occupancy stream and watermark model
  // ---------------------------------------------------------------------------
  bit walk_on = 0;
  int unsigned mark_model[4];
  int unsigned queue_mark_model[NUM_QUEUES];
  int unsigned group_mark_model[NUM_GROUPS];

  function automatic [COUNT_W-1:0] step(input [COUNT_W-1:0] value, input int limit);
    int next = int'(value) + $urandom_range(8) - 4;
    if (next < 0) next = 0;
    if (next > limit) next = limit;
    return COUNT_W'(next);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (mark_model[i]) mark_model[i] = 0;
      foreach (queue_mark_model[i]) queue_mark_model[i] = 0;
      foreach (group_mark_model[i]) group_mark_model[i] = 0;
    end else begin
      if (obs_buffer_used > mark_model[0]) mark_model[0] = obs_buffer_used;
      if (obs_shared_used > mark_model[1]) mark_model[1] = obs_shared_used;
      if (obs_headroom_used > mark_model[2]) mark_model[2] = obs_headroom_used;
      if (obs_desc_used > mark_model[3]) mark_model[3] = obs_desc_used;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (obs_queue_count[q*COUNT_W+:COUNT_W] > queue_mark_model[q])
          queue_mark_model[q] = obs_queue_count[q*COUNT_W+:COUNT_W];
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        automatic
        int unsigned
        total = obs_group_shared[g*COUNT_W+:COUNT_W] + obs_group_headroom[g*COUNT_W+:COUNT_W];
        if (total > group_mark_model[g]) group_mark_model[g] = total;
      end
    end
    if (walk_on) begin
      obs_buffer_used   <= step(obs_buffer_used, NUM_CELLS);
      obs_shared_used   <= step(obs_shared_used, NUM_CELLS);
      obs_headroom_used <= step(obs_headroom_used, 2000);
      obs_desc_used     <= step(obs_desc_used, NUM_CELLS);
      for (int q = 0; q < NUM_QUEUES; q++)
      obs_queue_count[q*COUNT_W+:COUNT_W] <= step(obs_queue_count[q*COUNT_W+:COUNT_W], 3000);
      for (int g = 0; g < NUM_GROUPS; g++) begin
        obs_group_shared[g*COUNT_W+:COUNT_W] <= step(obs_group_shared[g*COUNT_W+:COUNT_W], 2000);
        obs_group_headroom[g*COUNT_W+:COUNT_W] <= step(obs_group_headroom[g*COUNT_W+:COUNT_W], 500);
      end
    end
  end

  `include "tb_registers_tests.svh"

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reset_values";
    $display("running %s", test_name);
    reset_all();
    case (test_name)
      "reset_values":        test_reset_values();
      "access_types":        test_access_types();
      "byte_strobes":        test_byte_strobes();
      "commit":              test_commit();
      "drop_counters":       test_drop_counters();
      "drop_clear":          test_drop_clear();
      "watermarks":          test_watermarks();
      "sticky_errors":       test_sticky_errors();
      "unmapped":            test_unmapped();
      "core_reset":          test_core_reset();
      "core_reset_mid":      test_core_reset_mid();
      "apb_reset_mid":       test_apb_reset_mid();
      "drop_reset":          test_drop_reset();
      "drop_single":         test_drop_single();
      "apb_reset_after_req": test_apb_reset_after_req();
      "core_reset_answered": test_core_reset_answered();
      default:               $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (10) @(posedge pclk);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
