// =============================================================================
// tb_ram.sv : unit testbench for the RAM wrapper
// =============================================================================
module tb_ram #(
    parameter DEPTH = 1024,
    parameter WIDTH = 12
) ();

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam DATA_WORDS = (WIDTH + 31) / 32;

  // ===========================================================================
  // Clock and the wrapper
  // ===========================================================================
  reg clk = 1'b0;
  always #1 clk = ~clk;

  reg               wr_en = 1'b0;
  reg  [ADDR_W-1:0] wr_addr = '0;
  reg  [ WIDTH-1:0] wr_data = '0;
  reg               rd_en = 1'b0;
  reg  [ADDR_W-1:0] rd_addr = '0;
  wire [ WIDTH-1:0] rd_data;

  ick_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // ===========================================================================
  // Reference array
  // ===========================================================================
  typedef enum {
    EXPECT_NONE,
    EXPECT_DATA,
    EXPECT_UNWRITTEN,
    EXPECT_COLLISION
  } expect_t;

  logic        [WIDTH-1:0] model_mem                 [DEPTH];
  bit                      written                   [DEPTH];
  expect_t                 expect_kind = EXPECT_NONE;
  logic        [WIDTH-1:0] expect_data;
  bit                      last_wr_en = 1'b0;
  int unsigned             last_wr_addr = 0;

  string                   test_name;
  int unsigned             errors = 0;
  int unsigned             run_cycles = 20000;

  // Counts of the cases each test must reach
  int unsigned             data_checks = 0;
  int unsigned             hold_checks = 0;
  int unsigned             collisions = 0;
  int unsigned             after_write = 0;
  int unsigned             beside_write = 0;

  // Expected value of each read, taken before the write of the same edge
  always @(posedge clk) begin
    if (rd_en) begin
      if (wr_en && (wr_addr == rd_addr)) begin
        expect_kind <= EXPECT_COLLISION;
        collisions++;
      end else if (!written[rd_addr]) begin
        expect_kind <= EXPECT_UNWRITTEN;
      end else begin
        expect_kind <= EXPECT_DATA;
        expect_data <= model_mem[rd_addr];
        if (last_wr_en && (last_wr_addr == rd_addr)) after_write++;
        if (last_wr_en && (last_wr_addr == (rd_addr ^ 1))) beside_write++;
      end
    end
    if (wr_en) begin
      model_mem[wr_addr] <= wr_data;
      written[wr_addr]   <= 1'b1;
    end
    last_wr_en   <= wr_en;
    last_wr_addr <= wr_addr;
  end

  // Read data is checked on every cycle, so a value that does not hold
  // between reads is caught too.
  bit read_this_cycle = 1'b0;

  always @(posedge clk) read_this_cycle <= rd_en;

  always @(negedge clk) begin
    case (expect_kind)
      EXPECT_DATA: begin
        if (rd_data !== expect_data) begin
          $error("read data %h, expected %h", rd_data, expect_data);
          errors++;
        end
        if (read_this_cycle) data_checks++;
        else hold_checks++;
      end
      EXPECT_COLLISION: begin
`ifndef VERILATOR
        if (rd_data !== {WIDTH{1'bx}}) begin
          $error("read of the entry written in the same cycle gave %h, expected X", rd_data);
          errors++;
        end
`endif
      end
      default: ;
    endcase
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  function automatic [WIDTH-1:0] random_data();
    logic [DATA_WORDS*32-1:0] value;
    for (int word = 0; word < DATA_WORDS; word++) value[word*32+:32] = $urandom;
    return value[WIDTH-1:0];
  endfunction

  function automatic int unsigned random_addr();
    return $urandom % DEPTH;
  endfunction

  // Address near a recent one: the same entry, its neighbour or one close by
  int unsigned recent[4];

  function automatic int unsigned nearby_addr();
    int unsigned base;
    base = recent[$urandom%4];
    case ($urandom % 4)
      0: return base;
      1: return base ^ 1;
      2: return (base + 1) % DEPTH;
      default: return (base ^ 2) % DEPTH;
    endcase
  endfunction

  // One cycle of inputs, applied after a rising edge
  task automatic step(input bit write, input int unsigned write_addr, input bit read,
                      input int unsigned read_addr);
    wr_en   <= write;
    wr_addr <= write_addr[ADDR_W-1:0];
    wr_data <= random_data();
    rd_en   <= read;
    rd_addr <= read_addr[ADDR_W-1:0];
    if (write) begin
      recent[$urandom%4] = write_addr;
    end
    @(posedge clk);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) step(1'b0, 0, 1'b0, 0);
  endtask

  task automatic write(input int unsigned addr);
    step(1'b1, addr, 1'b0, 0);
  endtask

  task automatic read(input int unsigned addr);
    step(1'b0, 0, 1'b1, addr);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  // Random reads and writes, half of them near recent writes
  task automatic run_random();
    int unsigned write_rate;
    int unsigned read_rate;
    for (int cycle = 0; cycle < run_cycles; cycle++) begin
      if (cycle % 1000 == 0) begin
        write_rate = 30 + $urandom % 71;
        read_rate  = 30 + $urandom % 71;
      end
      step(($urandom % 100) < write_rate, ($urandom % 2) ? random_addr() : nearby_addr(),
           ($urandom % 100) < read_rate, ($urandom % 2) ? random_addr() : nearby_addr());
    end
  endtask

  // Short sequences on one entry and its neighbour
  task automatic run_back_to_back();
    int unsigned addr;
    int unsigned other;
    int unsigned block;
    for (int round = 0; round < run_cycles / 40; round++) begin
      addr  = random_addr();
      other = ((addr ^ 1) < DEPTH) ? (addr ^ 1) : addr;
      write(other);

      // Read one and two cycles after a write
      write(addr);
      read(addr);
      read(addr);

      // Neighbour read while the write lands
      write(addr);
      read(other);
      read(addr);

      // Two writes to one entry, then a read
      write(addr);
      write(addr);
      read(addr);
      read(addr);

      // Neighbours written back to back, each read the cycle after
      write(addr);
      step(1'b1, other, 1'b1, addr);
      step(1'b0, 0, 1'b1, other);
      read(addr);

      // Four aligned entries written back to back, then read in reverse
      block = ((addr & ~3) + 3 < DEPTH) ? (addr & ~3) : 0;
      for (int offset = 0; offset < 4; offset++) write(block + offset);
      for (int offset = 3; offset >= 0; offset--) read(block + offset);

      // Read and write of one entry in one cycle, then the read after
      step(1'b1, addr, 1'b1, addr);
      read(addr);

      // Write beside a read of the same word in one cycle
      step(1'b1, other, 1'b1, addr);
      read(other);

      // Held data while writes go on
      read(addr);
      write(addr);
      write(other);
      idle(2);
    end
  endtask

  // Every entry written and read back, in both directions
  task automatic run_fill();
    for (int addr = 0; addr < DEPTH; addr++) write(addr);
    for (int addr = 0; addr < DEPTH; addr++) read(addr);
    for (int addr = DEPTH - 1; addr >= 0; addr--) begin
      step(1'b1, addr, addr < DEPTH - 1, addr + 1);
    end
    for (int addr = 0; addr < DEPTH; addr++) begin
      step(1'b1, addr, addr > 0, addr - 1);
    end
    read(DEPTH - 1);
    for (int count = 0; count < DEPTH; count++) read(random_addr());
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  task automatic require(input string what, input int unsigned count);
    if (count == 0) begin
      $error("no %s was checked", what);
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    void'($value$plusargs("RUN=%d", run_cycles));
    for (int slot = 0; slot < 4; slot++) recent[slot] = random_addr();

    // Write enable is held low for a few cycles first, as in a reset
    @(posedge clk);
    idle(4);

    case (test_name)
      "random":       run_random();
      "back_to_back": run_back_to_back();
      "fill":         run_fill();
      default:        $fatal(1, "unknown test %s", test_name);
    endcase
    idle(4);

    require("read", data_checks);
    require("read one cycle after a write of the entry", after_write);
    if (test_name != "fill") begin
      require("held read", hold_checks);
      require("read of the same entry in the write cycle", collisions);
      if (DEPTH > 1) require("read beside the entry written the cycle before", beside_write);
    end

    $display(
        "tb_ram DEPTH=%0d WIDTH=%0d: %0d reads, %0d held, %0d after a write, %0d beside a write, %0d collisions",
        DEPTH, WIDTH, data_checks, hold_checks, after_write, beside_write, collisions);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
