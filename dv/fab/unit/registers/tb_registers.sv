// =============================================================================
// tb_registers.sv : unit testbench of the fabric registers
// =============================================================================
`timescale 1ns / 1ps
`include "ick_fab_defs.vh"

module tb_registers #(
    parameter NUM_NODES = 32,
    parameter NUM_LINKS = 4,
    parameter WINDOW    = 256
);

  // ---------------------------------------------------------------------------
  // Sizes and the register map, written from the specification
  // ---------------------------------------------------------------------------
  localparam L = 2;
  localparam NODE_W = (NUM_NODES > 1) ? $clog2(NUM_NODES) : 1;
  localparam OCC_W = $clog2(WINDOW) + 1;
  localparam FLOW_WORDS = (NUM_NODES + 15) / 16;
  localparam RX_KINDS = 7;
  localparam TX_KINDS = 3;
  localparam LINK_KINDS = 5;

  localparam [31:0] ID_VALUE = 32'h49434602;
  localparam [31:0] NODE_MASK = (32'd1 << NODE_W) - 1;
  localparam [31:0] PEER_MASK = (NUM_NODES == 32) ? 32'hFFFF_FFFF : ((32'd1 << NUM_NODES) - 1);
  localparam [31:0] LINK_MASK = (32'd1 << NUM_LINKS) - 1;

  localparam [15:0] ADDR_ID = 16'h0000;
  localparam [15:0] ADDR_STATUS = 16'h0004;
  localparam [15:0] ADDR_ERROR = 16'h0008;
  localparam [15:0] ADDR_LINK_UP = 16'h0010;
  localparam [15:0] ADDR_RX_FLOW_UP = 16'h0014;
  localparam [15:0] ADDR_TX_FLOW_STATE = 16'h0018;
  localparam [15:0] ADDR_NODE_CONTROL = 16'h0100;
  localparam [15:0] ADDR_NODE_ID = 16'h0104;
  localparam [15:0] ADDR_QUANTUM = 16'h0110;
  localparam [15:0] ADDR_RATE = 16'h0114;
  localparam [15:0] ADDR_REFRESH_PERIOD = 16'h0124;
  localparam [15:0] ADDR_STATUS_STEP = 16'h0128;
  localparam [15:0] ADDR_WEIGHT = 16'h0200;
  localparam [15:0] ADDR_RX = 16'h1000;
  localparam [15:0] ADDR_TX = 16'h2000;
  localparam [15:0] ADDR_LINK = 16'h3000;

  // Configuration words from 0x0100, with their masks and reset values
  localparam CONFIG_WORDS = 11;
  bit [31:0] config_mask [CONFIG_WORDS];
  bit [31:0] config_reset[CONFIG_WORDS];

  initial begin
    config_mask = '{
        32'h1,
        NODE_MASK,
        PEER_MASK,
        LINK_MASK,
        32'hFF,
        32'h3FF,
        32'hFFFF,
        32'hFFFF,
        32'hFFFF,
        32'hFFFF,
        32'hFFFF
    };
    config_reset = '{
        32'd0,
        32'd0,
        PEER_MASK,
        LINK_MASK,
        32'd8,
        32'd512,
        32'd64,
        32'd4096,
        32'd4096,
        32'd1024,
        32'd32
    };
  end

  // ---------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------
  reg clk = 1'b0;
  reg pclk = 1'b0;
  reg rst_n = 1'b0;
  reg presetn = 1'b0;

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
  reg                    psel = 1'b0;
  reg                    penable = 1'b0;
  reg                    pwrite = 1'b0;
  reg  [           15:0] paddr = 16'd0;
  reg  [           31:0] pwdata = 32'd0;
  reg  [            3:0] pstrb = 4'd0;
  reg  [            2:0] pprot = 3'd0;
  wire [           31:0] prdata;
  wire                   pready;
  wire                   pslverr;

  wire [     NODE_W-1:0] cfg_node_id;
  wire                   cfg_node_enable;
  wire [  NUM_NODES-1:0] cfg_peer_enable;
  wire [  NUM_LINKS-1:0] cfg_link_enable;
  wire [            7:0] cfg_quantum;
  wire [NUM_NODES*8-1:0] cfg_weight;
  wire [            9:0] cfg_rate;
  wire [           15:0] cfg_bucket_depth;
  wire [           15:0] cfg_loss_timeout;
  wire [           15:0] cfg_quiet_time;
  wire [           15:0] cfg_refresh_period;
  wire [           15:0] cfg_status_step;

  reg                    node_active = 1'b0;
  reg  [  NUM_LINKS-1:0] link_up = '0;
  reg  [NUM_NODES*2-1:0] tx_flow_state = '0;
  reg  [  NUM_NODES-1:0] rx_flow_up = '0;
  reg  [          L-1:0] tx_event_valid = '0;
  reg  [   L*NODE_W-1:0] tx_event_dest = '0;
  reg  [        L*2-1:0] tx_event_kind = '0;
  reg  [          L-1:0] release_valid = '0;
  reg  [   L*NODE_W-1:0] release_src = '0;
  reg                    skip_valid = 1'b0;
  reg  [     NODE_W-1:0] skip_src = '0;
  reg  [          L-1:0] drop_valid = '0;
  reg  [   L*NODE_W-1:0] drop_src = '0;
  reg  [        L*2-1:0] drop_cause = '0;
  reg                    flushed_valid = 1'b0;
  reg  [     NODE_W-1:0] flushed_src = '0;
  reg  [      OCC_W-1:0] flushed_cells = '0;
  reg                    status_down_valid = 1'b0;
  reg  [     NODE_W-1:0] status_down_src = '0;
  reg  [  NUM_LINKS-1:0] link_sent = '0;
  reg  [  NUM_LINKS-1:0] link_discarded = '0;
  reg  [  NUM_LINKS-1:0] link_received = '0;
  reg  [  NUM_LINKS-1:0] link_check_error = '0;
  reg  [  NUM_LINKS-1:0] link_header_error = '0;

  ick_fab_registers #(
      .NUM_NODES(NUM_NODES),
      .NUM_LINKS(NUM_LINKS),
      .WINDOW   (WINDOW)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .pclk              (pclk),
      .presetn           (presetn),
      .s_apb_psel        (psel),
      .s_apb_penable     (penable),
      .s_apb_pwrite      (pwrite),
      .s_apb_paddr       (paddr),
      .s_apb_pwdata      (pwdata),
      .s_apb_pstrb       (pstrb),
      .s_apb_pprot       (pprot),
      .s_apb_prdata      (prdata),
      .s_apb_pready      (pready),
      .s_apb_pslverr     (pslverr),
      .cfg_node_id       (cfg_node_id),
      .cfg_node_enable   (cfg_node_enable),
      .cfg_peer_enable   (cfg_peer_enable),
      .cfg_link_enable   (cfg_link_enable),
      .cfg_quantum       (cfg_quantum),
      .cfg_weight        (cfg_weight),
      .cfg_rate          (cfg_rate),
      .cfg_bucket_depth  (cfg_bucket_depth),
      .cfg_loss_timeout  (cfg_loss_timeout),
      .cfg_quiet_time    (cfg_quiet_time),
      .cfg_refresh_period(cfg_refresh_period),
      .cfg_status_step   (cfg_status_step),
      .node_active       (node_active),
      .link_up           (link_up),
      .tx_flow_state     (tx_flow_state),
      .rx_flow_up        (rx_flow_up),
      .tx_event_valid    (tx_event_valid),
      .tx_event_dest     (tx_event_dest),
      .tx_event_kind     (tx_event_kind),
      .release_valid     (release_valid),
      .release_src       (release_src),
      .skip_valid        (skip_valid),
      .skip_src          (skip_src),
      .drop_valid        (drop_valid),
      .drop_src          (drop_src),
      .drop_cause        (drop_cause),
      .flushed_valid     (flushed_valid),
      .flushed_src       (flushed_src),
      .flushed_cells     (flushed_cells),
      .status_down_valid (status_down_valid),
      .status_down_src   (status_down_src),
      .link_sent         (link_sent),
      .link_discarded    (link_discarded),
      .link_received     (link_received),
      .link_check_error  (link_check_error),
      .link_header_error (link_header_error)
  );

  // The access strobe marks the served cycle, which fixes the instant that
  // a counter read samples.
  wire served_strobe = dut.access_valid_reg;

  // ---------------------------------------------------------------------------
  // Test control and watchdog
  // ---------------------------------------------------------------------------
  string test_name;
  int errors = 0;
  int unsigned core_cycles = 0;

  always @(posedge clk) begin
    core_cycles <= core_cycles + 1;
    if (core_cycles > 3000000) $fatal(1, "watchdog: %0d core cycles", core_cycles);
  end

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // A count read in served cycle a holds the events of every cycle before a.
  // A clear drops those and keeps the events of cycle a and later. An event
  // is lost when the core reset is low in its cycle or the next one.
  bit [31:0] rx_total[NUM_NODES][RX_KINDS];
  bit [31:0] rx_held[NUM_NODES][RX_KINDS];
  bit [31:0] tx_total[NUM_NODES][TX_KINDS];
  bit [31:0] tx_held[NUM_NODES][TX_KINDS];
  bit [31:0] link_total[NUM_LINKS][LINK_KINDS];
  bit [31:0] link_held[NUM_LINKS][LINK_KINDS];
  bit [2:0] error_total;
  bit [2:0] error_held;
  bit [31:0] config_model[CONFIG_WORDS];
  bit [7:0] weight_model[NUM_NODES];

  // The request the master has issued, and what the model expects of it
  bit request_write;
  bit [15:0] request_addr;
  bit [31:0] request_wdata;
  bit [3:0] request_strb;
  bit request_served;
  bit [31:0] expect_data;
  bit expect_error;
  int response_wait;
  int served_count = 0;

  function automatic [31:0] strobe_mask(input [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic void model_reset();
    foreach (rx_total[s, c]) begin
      rx_total[s][c] = 0;
      rx_held[s][c]  = 0;
    end
    foreach (tx_total[d, c]) begin
      tx_total[d][c] = 0;
      tx_held[d][c]  = 0;
    end
    foreach (link_total[k, c]) begin
      link_total[k][c] = 0;
      link_held[k][c]  = 0;
    end
    error_total = 0;
    error_held  = 0;
    foreach (config_model[i]) config_model[i] = config_reset[i];
    foreach (weight_model[s]) weight_model[s] = 8'd1;
  endfunction

  // Kinds of a mapped offset
  localparam KIND_NONE = 0;
  localparam KIND_RO = 1;
  localparam KIND_ERROR = 2;
  localparam KIND_CONFIG = 3;
  localparam KIND_WEIGHT = 4;
  localparam KIND_RX = 5;
  localparam KIND_TX = 6;
  localparam KIND_LINK = 7;

  function automatic void decode(input [15:0] addr, output int kind, output int index,
                                 output int slot);
    kind  = KIND_NONE;
    index = 0;
    slot  = 0;
    if (addr[1:0] != 0) return;
    if (addr == ADDR_ID || addr == ADDR_STATUS || addr == ADDR_LINK_UP ||
        addr == ADDR_RX_FLOW_UP) begin
      kind = KIND_RO;
    end else if (addr == ADDR_ERROR) begin
      kind = KIND_ERROR;
    end else if (addr >= ADDR_TX_FLOW_STATE && addr < ADDR_TX_FLOW_STATE + 4 * FLOW_WORDS) begin
      kind = KIND_RO;
    end else if (addr >= ADDR_NODE_CONTROL && addr < ADDR_NODE_CONTROL + 4 * CONFIG_WORDS) begin
      kind  = KIND_CONFIG;
      index = (addr - ADDR_NODE_CONTROL) / 4;
    end else if (addr >= ADDR_WEIGHT && addr < ADDR_WEIGHT + 4 * NUM_NODES) begin
      kind  = KIND_WEIGHT;
      index = (addr - ADDR_WEIGHT) / 4;
    end else if (addr >= ADDR_RX && addr < ADDR_RX + 32 * NUM_NODES) begin
      index = (addr - ADDR_RX) / 32;
      slot  = (addr % 32) / 4;
      if (slot < RX_KINDS) kind = KIND_RX;
    end else if (addr >= ADDR_TX && addr < ADDR_TX + 16 * NUM_NODES) begin
      index = (addr - ADDR_TX) / 16;
      slot  = (addr % 16) / 4;
      if (slot < TX_KINDS) kind = KIND_TX;
    end else if (addr >= ADDR_LINK && addr < ADDR_LINK + 32 * NUM_LINKS) begin
      index = (addr - ADDR_LINK) / 32;
      slot  = (addr % 32) / 4;
      if (slot < LINK_KINDS) kind = KIND_LINK;
    end
  endfunction

  // Value of a read-only word from the inputs of the served cycle
  function automatic [31:0] read_only_value(input [15:0] addr);
    case (addr)
      ADDR_ID: return ID_VALUE;
      ADDR_STATUS: return {30'd0, config_model[0][0], node_active};
      ADDR_LINK_UP: return 32'(link_up);
      ADDR_RX_FLOW_UP: return 32'(rx_flow_up);
      default: begin
        bit [31:0] word = 0;
        int w = (addr - ADDR_TX_FLOW_STATE) / 4;
        for (int i = 0; i < 16; i++) begin
          if (16 * w + i < NUM_NODES) word[2*i+:2] = tx_flow_state[2*(16*w+i)+:2];
        end
        return word;
      end
    endcase
  endfunction

  function automatic bit config_refused(input int index, input [31:0] merged);
    case (index)
      1: return config_model[0][0];
      4: return merged < 4;
      5: return merged > 512;
      9: return merged < 64;
      10: return merged == 0;
      default: return 1'b0;
    endcase
  endfunction

  // Serves the master's request in the model, at the end of served cycle a
  function automatic void model_serve();
    int kind, index, slot;
    bit [31:0] mask = strobe_mask(request_strb);
    bit clear = request_write && (request_strb != 0);
    decode(request_addr, kind, index, slot);
    expect_error = 1'b0;
    expect_data  = 32'd0;
    case (kind)
      KIND_NONE: expect_error = 1'b1;
      KIND_RO:   if (!request_write) expect_data = read_only_value(request_addr);
      KIND_ERROR: begin
        if (!request_write) expect_data = {29'd0, error_total};
        else error_total = error_total & ~(request_wdata[2:0] & mask[2:0]);
      end
      KIND_CONFIG: begin
        bit [31:0] merged = ((config_model[index] & ~mask) | (request_wdata & mask)) &
            config_mask[index];
        if (!request_write) expect_data = config_model[index];
        else if (config_refused(index, merged)) expect_error = 1'b1;
        else config_model[index] = merged;
      end
      KIND_WEIGHT: begin
        if (!request_write) expect_data = {24'd0, weight_model[index]};
        else
          weight_model[index] = (weight_model[index] & ~mask[7:0]) | (request_wdata[7:0] & mask[7:0]);
      end
      KIND_RX: begin
        if (!request_write) expect_data = rx_total[index][slot];
        else if (clear) rx_total[index][slot] = 0;
      end
      KIND_TX: begin
        if (!request_write) expect_data = tx_total[index][slot];
        else if (clear) tx_total[index][slot] = 0;
      end
      default: begin
        if (!request_write) expect_data = link_total[index][slot];
        else if (clear) link_total[index][slot] = 0;
      end
    endcase
  endfunction

  // Held events join the totals at the end of the cycle after their own
  function automatic void fold_held();
    foreach (rx_total[s, c]) begin
      rx_total[s][c] += rx_held[s][c];
      rx_held[s][c] = 0;
    end
    foreach (tx_total[d, c]) begin
      tx_total[d][c] += tx_held[d][c];
      tx_held[d][c] = 0;
    end
    foreach (link_total[k, c]) begin
      link_total[k][c] += link_held[k][c];
      link_held[k][c] = 0;
    end
    error_total |= error_held;
    error_held = 0;
  endfunction

  // Events presented in the cycle that ends at this edge
  function automatic void collect_events();
    for (int lane = 0; lane < L; lane++) begin
      int src = drop_src[lane*NODE_W+:NODE_W];
      int cause = drop_cause[2*lane+:2];
      int dest = tx_event_dest[lane*NODE_W+:NODE_W];
      int kind = tx_event_kind[2*lane+:2];
      if (release_valid[lane]) rx_held[release_src[lane*NODE_W+:NODE_W]][0]++;
      if (drop_valid[lane]) begin
        case (cause)
          `ICK_FAB_DROP_STALE: rx_held[src][2]++;
          `ICK_FAB_DROP_DUPLICATE: rx_held[src][3]++;
          `ICK_FAB_DROP_WINDOW: begin
            rx_held[src][4]++;
            error_held[0] = 1'b1;
          end
          default: rx_held[src][5]++;
        endcase
      end
      if (tx_event_valid[lane]) begin
        case (kind)
          `ICK_FAB_TX_SENT: tx_held[dest][0]++;
          `ICK_FAB_TX_NO_CREDIT: begin
            tx_held[dest][1]++;
            error_held[1] = 1'b1;
          end
          default: tx_held[dest][2]++;
        endcase
      end
    end
    if (skip_valid) rx_held[skip_src][1]++;
    if (status_down_valid) rx_held[status_down_src][5]++;
    if (flushed_valid) rx_held[flushed_src][6] += flushed_cells;
    for (int k = 0; k < NUM_LINKS; k++) begin
      link_held[k][0] += link_sent[k];
      link_held[k][1] += link_received[k];
      link_held[k][2] += link_check_error[k];
      link_held[k][3] += link_header_error[k];
      link_held[k][4] += link_discarded[k];
      if (link_discarded[k]) error_held[2] = 1'b1;
    end
  endfunction

  // The response is settled two cycles after the served cycle, so a core
  // reset before then turns it into an error.
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      if (response_wait > 0) begin
        expect_error = 1'b1;
        expect_data  = 32'd0;
      end
      response_wait = 0;
    end else begin
      if (response_wait > 0) response_wait--;
      fold_held();
      if (served_strobe) begin
        if (request_served) fail("one request served twice");
        request_served = 1'b1;
        served_count++;
        response_wait = 2;
        model_serve();
      end
      collect_events();
    end
  end

  // ---------------------------------------------------------------------------
  // Event and status stimulus
  // ---------------------------------------------------------------------------
  bit traffic_on = 0;
  bit status_on = 0;
  int unsigned event_percent = 50;
  int unsigned source_base = 0;
  int unsigned source_span = NUM_NODES;
  bit force_collisions = 0;
  bit traffic_was_on = 0;

  function automatic [NODE_W-1:0] pick_node();
    return NODE_W'(source_base + $urandom_range(source_span - 1));
  endfunction

  function automatic bit chance();
    return $urandom_range(99) < event_percent;
  endfunction

  always @(negedge clk) begin
    if (traffic_on) begin
      automatic bit [NODE_W-1:0] focus = pick_node();
      for (int lane = 0; lane < L; lane++) begin
        release_valid[lane] <= chance();
        release_src[lane*NODE_W+:NODE_W] <= force_collisions ? focus : pick_node();
        drop_valid[lane] <= chance();
        drop_src[lane*NODE_W+:NODE_W] <= force_collisions ? focus : pick_node();
        drop_cause[2*lane+:2] <= force_collisions ? 2'(`ICK_FAB_DROP_FLOW_DOWN) : 2'($urandom);
        tx_event_valid[lane] <= chance();
        tx_event_dest[lane*NODE_W+:NODE_W] <= force_collisions ? focus : pick_node();
        tx_event_kind[2*lane+:2] <= force_collisions ? 2'(`ICK_FAB_TX_NO_CREDIT) :
            2'($urandom_range(
            2
        ));
      end
      skip_valid <= chance();
      skip_src <= pick_node();
      status_down_valid <= force_collisions ? 1'b1 : chance();
      status_down_src <= force_collisions ? focus : pick_node();
      flushed_valid <= chance();
      flushed_src <= force_collisions ? focus : pick_node();
      flushed_cells <= ($urandom_range(3) == 0) ? OCC_W'(WINDOW) : OCC_W'($urandom_range(WINDOW));
      for (int k = 0; k < NUM_LINKS; k++) begin
        link_sent[k] <= chance();
        link_received[k] <= chance();
        link_check_error[k] <= chance();
        link_header_error[k] <= chance();
        link_discarded[k] <= chance();
      end
    end else if (traffic_was_on) begin
      release_valid <= '0;
      drop_valid <= '0;
      tx_event_valid <= '0;
      skip_valid <= 1'b0;
      status_down_valid <= 1'b0;
      flushed_valid <= 1'b0;
      link_sent <= '0;
      link_received <= '0;
      link_check_error <= '0;
      link_header_error <= '0;
      link_discarded <= '0;
    end
    traffic_was_on = traffic_on;
    if (status_on) begin
      node_active <= 1'($urandom);
      link_up <= NUM_LINKS'($urandom);
      for (int n = 0; n < NUM_NODES; n++) tx_flow_state[2*n+:2] <= 2'($urandom);
      rx_flow_up <= NUM_NODES'({$urandom, $urandom});
    end
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  // Drives on the falling edge of pclk and samples there, half a cycle after
  // the slave's registers change.
  task automatic apb_access(input bit write, input [15:0] addr, input [31:0] wdata,
                            input [3:0] strb, output [31:0] rdata, output bit error,
                            output bit abandoned);
    int waits = 0;
    @(negedge pclk);
    request_write  = write;
    request_addr   = addr;
    request_wdata  = wdata;
    request_strb   = write ? strb : 4'd0;
    request_served = 1'b0;
    expect_error   = 1'b1;
    expect_data    = 32'd0;
    psel           = 1'b1;
    penable        = 1'b0;
    pwrite         = write;
    paddr          = addr;
    pwdata         = wdata;
    pstrb          = write ? strb : 4'd0;
    pprot          = 3'($urandom);
    @(negedge pclk);
    penable   = 1'b1;
    abandoned = 1'b0;
    forever begin
      if (!presetn) begin
        abandoned = 1'b1;
        break;
      end
      if (pready) break;
      @(negedge pclk);
      waits++;
      if (waits > 2000) $fatal(1, "APB access to 0x%04h never completed", addr);
    end
    rdata = prdata;
    error = pslverr;
    @(negedge pclk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // Compares the response with the model's
  task automatic access (input bit write, input [15:0] addr, input [31:0] wdata, input [3:0] strb,
                         input string what);
    bit [31:0] rdata;
    bit error;
    bit abandoned;
    apb_access(write, addr, wdata, strb, rdata, error, abandoned);
    if (abandoned) return;
    if (error !== expect_error || rdata !== expect_data)
      fail($sformatf(
           "%s: %s 0x%04h: expected %0s 0x%08h, seen %0s 0x%08h",
           what,
           write ? "write" : "read",
           addr,
           expect_error ? "PSLVERR" : "OKAY",
           expect_data,
           error ? "PSLVERR" : "OKAY",
           rdata
           ));
  endtask

  task automatic read(input [15:0] addr, input string what);
    access (1'b0, addr, 32'd0, 4'd0, what);
  endtask

  task automatic write(input [15:0] addr, input [31:0] data, input string what);
    access (1'b1, addr, data, 4'hF, what);
  endtask

  // Reads with a known outcome, for the checks that do not go through the
  // model
  task automatic expect_read(input [15:0] addr, input [31:0] expected, input string what);
    bit [31:0] rdata;
    bit error;
    bit abandoned;
    apb_access(1'b0, addr, 32'd0, 4'd0, rdata, error, abandoned);
    if (error || rdata !== expected)
      fail($sformatf(
           "%s: read 0x%04h: expected 0x%08h, seen %0s 0x%08h",
           what,
           addr,
           expected,
           error ? "PSLVERR" : "OKAY",
           rdata
           ));
  endtask

  // ---------------------------------------------------------------------------
  // Map walks
  // ---------------------------------------------------------------------------
  function automatic void mapped_offsets(ref bit [15:0] list[$]);
    int kind, index, slot;
    list.delete();
    for (int addr = 0; addr < 16'h3100; addr += 4) begin
      decode(16'(addr), kind, index, slot);
      if (kind != KIND_NONE) list.push_back(16'(addr));
    end
  endfunction

  task automatic read_all(input string what);
    bit [15:0] list[$];
    mapped_offsets(list);
    foreach (list[i]) read(list[i], what);
  endtask

  task automatic read_counters(input string what);
    bit [15:0] list[$];
    int kind, index, slot;
    mapped_offsets(list);
    foreach (list[i]) begin
      decode(list[i], kind, index, slot);
      if (kind >= KIND_RX) read(list[i], what);
    end
  endtask

  // The configuration outputs against the model
  task automatic check_outputs(input string what);
    bit [31:0] seen[CONFIG_WORDS];
    seen = '{
        32'(cfg_node_enable),
        32'(cfg_node_id),
        32'(cfg_peer_enable),
        32'(cfg_link_enable),
        32'(cfg_quantum),
        32'(cfg_rate),
        32'(cfg_bucket_depth),
        32'(cfg_loss_timeout),
        32'(cfg_quiet_time),
        32'(cfg_refresh_period),
        32'(cfg_status_step)
    };
    foreach (seen[i]) begin
      if (seen[i] !== config_model[i])
        fail($sformatf(
             "%s: configuration word %0d drives 0x%08h, expected 0x%08h",
             what,
             i,
             seen[i],
             config_model[i]
             ));
    end
    for (int s = 0; s < NUM_NODES; s++) begin
      if (cfg_weight[8*s+:8] !== weight_model[s])
        fail(
            $sformatf(
            "%s: WEIGHT[%0d] drives %0d, expected %0d", what, s, cfg_weight[8*s+:8], weight_model[s]
            ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  task automatic reset_all;
    rst_n   <= 1'b0;
    presetn <= 1'b0;
    repeat (8) @(posedge pclk);
    presetn <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge pclk);
  endtask

  task automatic core_reset(input int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic quiet(input int cycles);
    traffic_on = 0;
    status_on  = 0;
    repeat (cycles) @(posedge clk);
  endtask

  `include "tb_registers_tests.svh"

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  initial begin
    model_reset();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reset_values";
    $display("running %s", test_name);
    reset_all();
    case (test_name)
      "reset_values":        test_reset_values();
      "access_types":        test_access_types();
      "byte_strobes":        test_byte_strobes();
      "refused_writes":      test_refused_writes();
      "node_id_lock":        test_node_id_lock();
      "unmapped":            test_unmapped();
      "status_inputs":       test_status_inputs();
      "counters":            test_counters();
      "counter_collisions":  test_counter_collisions();
      "counter_wrap":        test_counter_wrap();
      "reads_in_traffic":    test_reads_in_traffic();
      "clears_in_traffic":   test_clears_in_traffic();
      "sticky_errors":       test_sticky_errors();
      "core_reset_traffic":  test_core_reset_traffic();
      "core_reset_access":   test_core_reset_access();
      "apb_reset_access":    test_apb_reset_access();
      "first_access":        test_first_access();
      "apb_reset_after_req": test_apb_reset_after_req();
      "core_reset_answered": test_core_reset_answered();
      "random_mix":          test_random_mix();
      default:               $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (10) @(posedge pclk);
    if (served_count == 0) fail("no access reached the core");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
