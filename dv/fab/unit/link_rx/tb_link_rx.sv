// =============================================================================
// tb_link_rx.sv : unit testbench for link receive
// =============================================================================
`include "ick_fab_defs.vh"

module tb_link_rx #(
    parameter int NUM_NODES = 32,
    parameter int NUM_LINKS = 4,
    parameter int DATA_W    = 32
) ();

  // ===========================================================================
  // Sizes and link word layout
  // ===========================================================================
  localparam int WINDOW = 256;
  localparam int LANES = 2;
  localparam int NODE_W = $clog2(NUM_NODES);
  localparam int COUNT_W = 16;
  localparam int BACKLOG_W = 16;
  localparam int FIFO_DEPTH = 4;
  localparam int HEADER_W = 2 + 2 * NODE_W;
  localparam int BODY_W = (17 + DATA_W > 49) ? 17 + DATA_W : 49;
  localparam int LINK_W = HEADER_W + BODY_W;
  localparam int STARVE_LIMIT = 2 * NUM_LINKS;

  typedef logic [LINK_W-1:0] word_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic [          NODE_W-1:0] cfg_node_id = '0;
  logic                        node_active = 1'b1;
  logic [       NUM_LINKS-1:0] s_link_valid = '0;
  wire  [       NUM_LINKS-1:0] s_link_ready;
  logic [NUM_LINKS*LINK_W-1:0] s_link_word = '0;
  logic [       NUM_LINKS-1:0] s_link_error = '0;
  wire  [           LANES-1:0] arrival_valid;
  logic                        arrival_ready = 1'b0;
  wire  [    LANES*NODE_W-1:0] arrival_src;
  wire  [   LANES*COUNT_W-1:0] arrival_seq;
  wire  [           LANES-1:0] arrival_eop;
  wire  [    LANES*DATA_W-1:0] arrival_data;
  wire  [           LANES-1:0] credit_in_valid;
  wire  [    LANES*NODE_W-1:0] credit_in_src;
  wire  [   LANES*COUNT_W-1:0] credit_in_limit;
  wire  [   LANES*COUNT_W-1:0] credit_in_base;
  wire  [           LANES-1:0] credit_in_ack;
  wire  [           LANES-1:0] credit_in_resync;
  wire                         status_in_valid;
  wire  [          NODE_W-1:0] status_in_src;
  wire  [         COUNT_W-1:0] status_in_number;
  wire  [         COUNT_W-1:0] status_in_sent;
  wire  [       BACKLOG_W-1:0] status_in_backlog;
  wire                         status_in_init;
  wire  [       NUM_LINKS-1:0] link_received;
  wire  [       NUM_LINKS-1:0] link_check_error;
  wire  [       NUM_LINKS-1:0] link_header_error;

  always #5 clk = ~clk;

  ick_fab_link_rx #(
      .NUM_NODES(NUM_NODES),
      .NUM_LINKS(NUM_LINKS),
      .WINDOW   (WINDOW),
      .DATA_W   (DATA_W)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_node_id      (cfg_node_id),
      .node_active      (node_active),
      .s_link_valid     (s_link_valid),
      .s_link_ready     (s_link_ready),
      .s_link_word      (s_link_word),
      .s_link_error     (s_link_error),
      .arrival_valid    (arrival_valid),
      .arrival_ready    (arrival_ready),
      .arrival_src      (arrival_src),
      .arrival_seq      (arrival_seq),
      .arrival_eop      (arrival_eop),
      .arrival_data     (arrival_data),
      .credit_in_valid  (credit_in_valid),
      .credit_in_src    (credit_in_src),
      .credit_in_limit  (credit_in_limit),
      .credit_in_base   (credit_in_base),
      .credit_in_ack    (credit_in_ack),
      .credit_in_resync (credit_in_resync),
      .status_in_valid  (status_in_valid),
      .status_in_src    (status_in_src),
      .status_in_number (status_in_number),
      .status_in_sent   (status_in_sent),
      .status_in_backlog(status_in_backlog),
      .status_in_init   (status_in_init),
      .link_received    (link_received),
      .link_check_error (link_check_error),
      .link_header_error(link_header_error)
  );

  // ===========================================================================
  // Test knobs
  // ===========================================================================
  string  test_name;
  int     run_cycles = 5000;
  int     valid_percent = 60;
  int     data_percent = 50;
  int     credit_percent = 30;
  int     error_percent = 0;
  int     header_percent = 0;
  int     arrival_percent = 100;
  int     inactive_percent = 0;
  int     reset_at = -1;
  int     errors = 0;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // Every word taken is checked and either counted as dropped or queued on
  // its link. Each cycle the model moves the two oldest data heads in
  // order from the data pointer and the first two control heads from the
  // control pointer, a STATUS only when no STATUS comes before it, into the
  // output registers.
  int     cycle = 0;
  word_t  fifo_model                [NUM_LINKS] [$];
  int     data_pointer = 0;
  int     control_pointer = 0;
  bit     ready_model               [NUM_LINKS];
  bit     received_model            [NUM_LINKS];
  bit     check_model               [NUM_LINKS];
  bit     header_model              [NUM_LINKS];
  bit     arrival_valid_model       [    LANES];
  word_t  arrival_word_model        [    LANES];
  bit     credit_valid_model        [    LANES];
  word_t  credit_word_model         [    LANES];
  bit     status_valid_model = 1'b0;
  word_t  status_word_model;
  int     waiting                   [NUM_LINKS];

  longint words_taken = 0;
  longint data_out = 0;
  longint credits_out = 0;
  longint status_out = 0;
  longint check_drops = 0;
  longint header_drops = 0;
  longint inactive_drops = 0;
  longint credit_pairs = 0;
  longint status_passed = 0;

  function automatic int rand_range(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic int word_type(word_t word);
    return int'(word[1:0]);
  endfunction

  function automatic int word_source(word_t word);
    return int'(word[2+:NODE_W]);
  endfunction

  function automatic int word_dest(word_t word);
    return int'(word[2+NODE_W+:NODE_W]);
  endfunction

  function automatic logic [BODY_W-1:0] word_body(word_t word);
    return word[HEADER_W+:BODY_W];
  endfunction

  task automatic reset_model();
    data_pointer = 0;
    control_pointer = 0;
    status_valid_model = 1'b0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      fifo_model[link].delete();
      ready_model[link]    = 1'b0;
      received_model[link] = 1'b0;
      check_model[link]    = 1'b0;
      header_model[link]   = 1'b0;
      waiting[link]        = 0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      arrival_valid_model[lane] = 1'b0;
      credit_valid_model[lane]  = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Outputs against the model
  // ---------------------------------------------------------------------------
  task automatic check_outputs();
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (s_link_ready[link] !== ready_model[link]) begin
        fail($sformatf(
             "link %0d ready %0b, expected %0b", link, s_link_ready[link], ready_model[link]));
      end
      if (link_received[link] !== received_model[link] ||
          link_check_error[link] !== check_model[link] ||
          link_header_error[link] !== header_model[link]) begin
        fail($sformatf(
             "link %0d counts received %0b check %0b header %0b, expected %0b %0b %0b",
             link,
             link_received[link],
             link_check_error[link],
             link_header_error[link],
             received_model[link],
             check_model[link],
             header_model[link]
             ));
      end
    end

    for (int lane = 0; lane < LANES; lane++) begin
      logic [BODY_W-1:0] body;
      if (arrival_valid[lane] !== arrival_valid_model[lane]) begin
        fail($sformatf(
             "arrival lane %0d valid %0b, expected %0b",
             lane,
             arrival_valid[lane],
             arrival_valid_model[lane]
             ));
      end else if (arrival_valid_model[lane]) begin
        body = word_body(arrival_word_model[lane]);
        if (arrival_src[lane*NODE_W+:NODE_W] !== NODE_W'(word_source(
                arrival_word_model[lane]
            )) || arrival_seq[lane*COUNT_W+:COUNT_W] !== body[0+:16] || arrival_eop[lane] !==
                body[16] || arrival_data[lane*DATA_W+:DATA_W] !== body[17+:DATA_W]) begin
          fail($sformatf(
               "arrival lane %0d fields differ from word %h", lane, arrival_word_model[lane]));
        end
      end

      if (credit_in_valid[lane] !== credit_valid_model[lane]) begin
        fail($sformatf(
             "credit lane %0d valid %0b, expected %0b",
             lane,
             credit_in_valid[lane],
             credit_valid_model[lane]
             ));
      end else if (credit_valid_model[lane]) begin
        body = word_body(credit_word_model[lane]);
        if (credit_in_src[lane*NODE_W+:NODE_W] !== NODE_W'(word_source(
                credit_word_model[lane]
            )) || credit_in_limit[lane*COUNT_W+:COUNT_W] !== body[0+:16] ||
                credit_in_base[lane*COUNT_W+:COUNT_W] !== body[16+:16] ||
                credit_in_ack[lane] !== body[32] || credit_in_resync[lane] !== body[33]) begin
          fail($sformatf("credit lane %0d fields differ from word %h", lane, credit_word_model[lane]
               ));
        end
      end
    end

    if (status_in_valid !== status_valid_model) begin
      fail($sformatf("status valid %0b, expected %0b", status_in_valid, status_valid_model));
    end else if (status_valid_model) begin
      logic [BODY_W-1:0] body = word_body(status_word_model);
      if (status_in_src !== NODE_W'(word_source(
              status_word_model
          )) || status_in_number !== body[0+:16] || status_in_sent !== body[16+:16] ||
              status_in_backlog !== body[32+:16] || status_in_init !== body[48]) begin
        fail($sformatf("status fields differ from word %h", status_word_model));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // One cycle of the model
  // ---------------------------------------------------------------------------
  task automatic step_model();
    bit data_open = !(arrival_valid_model[0] || arrival_valid_model[1]) || arrival_ready;
    int data_links[$];
    int control_links[$];
    bit status_seen = 1'b0;
    bit status_head[NUM_LINKS];

    if (arrival_ready) begin
      data_out += arrival_valid_model[0] + arrival_valid_model[1];
      arrival_valid_model[0] = 1'b0;
      arrival_valid_model[1] = 1'b0;
    end

    // Picks from the heads
    if (node_active) begin
      if (data_open) begin
        for (int offset = 0; offset < NUM_LINKS; offset++) begin
          int link = (data_pointer + offset) % NUM_LINKS;
          if (fifo_model[link].size() > 0 && word_type(
                  fifo_model[link][0]
              ) == 1 && data_links.size() < 2) begin
            data_links.push_back(link);
          end
        end
      end
      for (int offset = 0; offset < NUM_LINKS; offset++) begin
        int link = (control_pointer + offset) % NUM_LINKS;
        int kind = (fifo_model[link].size() > 0) ? word_type(fifo_model[link][0]) : 0;
        status_head[link] = (kind == 3);
        if (kind == 2 || (kind == 3 && !status_seen)) begin
          if (control_links.size() < 2) control_links.push_back(link);
        end
        if (kind == 3 && status_seen && control_links.size() < 2) status_passed++;
        if (kind == 3) status_seen = 1'b1;
      end
    end

    if (data_open) begin
      for (int lane = 0; lane < LANES; lane++) begin
        arrival_valid_model[lane] = (lane < data_links.size());
        if (lane < data_links.size()) begin
          arrival_word_model[lane] = fifo_model[data_links[lane]].pop_front();
        end
      end
      if (data_links.size() > 0) data_pointer = (data_links[data_links.size()-1] + 1) % NUM_LINKS;
    end

    credit_valid_model[0] = 1'b0;
    credit_valid_model[1] = 1'b0;
    status_valid_model    = 1'b0;
    foreach (control_links[index]) begin
      int    link = control_links[index];
      word_t word = fifo_model[link].pop_front();
      if (word_type(word) == 3) begin
        status_valid_model = 1'b1;
        status_word_model  = word;
      end else if (!credit_valid_model[0]) begin
        credit_valid_model[0] = 1'b1;
        credit_word_model[0]  = word;
      end else begin
        credit_valid_model[1] = 1'b1;
        credit_word_model[1]  = word;
        credit_pairs++;
      end
    end
    if (control_links.size() > 0) control_pointer = (control_links[0] + 1) % NUM_LINKS;
    foreach (credit_valid_model[lane]) credits_out += credit_valid_model[lane];
    status_out += status_valid_model;

    // No control head waits longer than the bound while it is offered
    for (int link = 0; link < NUM_LINKS; link++) begin
      bit control_waiting = node_active && fifo_model[link].size() > 0 && word_type(
          fifo_model[link][0]
      ) != 1;
      bit taken = 1'b0;
      foreach (control_links[index]) if (control_links[index] == link) taken = 1'b1;
      if (control_waiting && !taken) waiting[link]++;
      else waiting[link] = 0;
      if (waiting[link] > STARVE_LIMIT) fail($sformatf("link %0d control head starved", link));
    end

    // Words taken from the links
    for (int link = 0; link < NUM_LINKS; link++) begin
      word_t word = s_link_word[link*LINK_W+:LINK_W];
      bit taken = s_link_valid[link] && ready_model[link];
      bit bad_header = (word_type(
          word
      ) == 0) || (word_dest(
          word
      ) != int'(cfg_node_id)) || (word_source(
          word
      ) == int'(cfg_node_id));
      received_model[link] = taken;
      check_model[link] = taken && node_active && s_link_error[link];
      header_model[link] = taken && node_active && !s_link_error[link] && bad_header;
      if (taken) words_taken++;
      if (check_model[link]) check_drops++;
      if (header_model[link]) header_drops++;
      if (taken && !node_active) inactive_drops++;
      if (taken && node_active && !s_link_error[link] && !bad_header) begin
        fifo_model[link].push_back(word);
      end
      if (!node_active) fifo_model[link].delete();
      if (fifo_model[link].size() > FIFO_DEPTH) fail($sformatf("link %0d FIFO overflow", link));
      ready_model[link] = (fifo_model[link].size() < FIFO_DEPTH);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus for the next cycle
  // ---------------------------------------------------------------------------
  function automatic word_t random_word();
    word_t word;
    int    kind;
    int    source;
    int    dest = int'(cfg_node_id);
    int    draw = rand_range(1, 100);
    for (int part = 0; part < LINK_W; part += 32) word[part+:32] = $urandom;
    if (draw <= data_percent) kind = 1;
    else if (draw <= data_percent + credit_percent) kind = 2;
    else kind = 3;
    do source = rand_range(0, NUM_NODES - 1); while (source == dest);
    if (rand_range(1, 100) <= header_percent) begin
      case (rand_range(
          0, 2
      ))
        0: kind = 0;
        1: dest = (dest + rand_range(1, NUM_NODES - 1)) % NUM_NODES;
        default: source = dest;
      endcase
    end
    word[1:0] = kind[1:0];
    word[2+:NODE_W] = NODE_W'(source);
    word[2+NODE_W+:NODE_W] = NODE_W'(dest);
    return word;
  endfunction

  task automatic drive_inputs();
    for (int link = 0; link < NUM_LINKS; link++) begin
      // A word offered is held until it is taken
      if (!s_link_valid[link] || s_link_ready[link]) begin
        s_link_valid[link] <= (rand_range(1, 100) <= valid_percent);
        s_link_word[link*LINK_W+:LINK_W] <= random_word();
        s_link_error[link] <= (rand_range(1, 100) <= error_percent);
      end
    end
    arrival_ready <= (rand_range(1, 100) <= arrival_percent);
    if (inactive_percent > 0 && rand_range(1, 1000) <= 5) begin
      node_active <= (rand_range(1, 100) > inactive_percent);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_model();
    end else begin
      check_outputs();
      step_model();
    end
    drive_inputs();
    cycle++;
  end

  // ===========================================================================
  // Configuration per test
  // ===========================================================================
  task automatic configure();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    case (test_name)
      "smoke": begin
        valid_percent = 30;
        run_cycles = 2000;
      end
      "random": begin
        valid_percent   = 70;
        error_percent   = 5;
        header_percent  = 5;
        arrival_percent = 70;
      end
      "control_heavy": begin
        valid_percent  = 90;
        data_percent   = 10;
        credit_percent = 45;
      end
      "status_heavy": begin
        valid_percent  = 90;
        data_percent   = 10;
        credit_percent = 10;
      end
      "backpressure": begin
        valid_percent = 95;
        data_percent = 80;
        credit_percent = 10;
        arrival_percent = 20;
      end
      "errors": begin
        valid_percent   = 80;
        error_percent   = 30;
        header_percent  = 30;
        arrival_percent = 80;
      end
      "inactive": begin
        valid_percent = 80;
        error_percent = 10;
        header_percent = 10;
        arrival_percent = 60;
        inactive_percent = 40;
      end
      "reset_mid": begin
        valid_percent = 80;
        error_percent = 5;
        header_percent = 5;
        arrival_percent = 50;
        reset_at = 2300;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    configure();
    $display("test %s, %0d links", test_name, NUM_LINKS);
    cfg_node_id = NODE_W'($urandom);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    for (int step = 0; step < run_cycles; step++) begin
      @(posedge clk);
      if (step == reset_at) begin
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end
    end

    // Drain with the node active and the reorder side ready
    valid_percent = 0;
    arrival_percent = 100;
    inactive_percent = 0;
    node_active <= 1'b1;
    repeat (40) @(posedge clk);
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (fifo_model[link].size() != 0) fail($sformatf("link %0d FIFO not drained", link));
    end
    if (arrival_valid != '0 || credit_in_valid != '0 || status_in_valid) begin
      fail("outputs still valid after the drain");
    end

    $display("words taken %0d: data %0d, credits %0d (%0d pairs), status %0d", words_taken,
             data_out, credits_out, credit_pairs, status_out);
    $display("dropped: check %0d, header %0d, inactive %0d; STATUS passed over %0d", check_drops,
             header_drops, inactive_drops, status_passed);
    if (data_out == 0 || credits_out == 0 || status_out == 0) fail("a message kind never left");
    if (test_name == "errors" && (check_drops == 0 || header_drops == 0)) fail("no drop counted");
    if (test_name == "inactive" && inactive_drops == 0) fail("no word dropped while inactive");
    if (test_name == "control_heavy" && credit_pairs == 0) fail("no two CREDITs in one cycle");
    if (test_name == "status_heavy" && status_passed == 0) fail("no STATUS was passed over");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #1;
    wait (cycle >= 100000);
    $fatal(1, "watchdog: test ran past 100000 cycles");
  end

endmodule
