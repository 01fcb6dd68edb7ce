// =============================================================================
// tb_link_tx.sv : unit testbench for link transmit
// =============================================================================
`include "ick_fab_defs.vh"

module tb_link_tx #(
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
  localparam int LINK_ID_W = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1;
  localparam int COUNT_W = 16;
  localparam int BACKLOG_W = 16;
  localparam int ROOM_W = 4;
  localparam int QUEUE_DEPTH = 8;
  localparam int HOLD_DEPTH = 2;
  localparam int HEADER_W = 2 + 2 * NODE_W;
  localparam int BODY_W = (17 + DATA_W > 49) ? 17 + DATA_W : 49;
  localparam int LINK_W = HEADER_W + BODY_W;

  typedef logic [LINK_W-1:0] word_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic [          NODE_W-1:0] cfg_node_id = '0;
  logic                        node_active = 1'b1;
  logic [       NUM_LINKS-1:0] cfg_link_enable = '1;
  logic [       NUM_LINKS-1:0] link_up = '1;
  logic [           LANES-1:0] cell_valid = '0;
  logic [    LANES*NODE_W-1:0] cell_dest = '0;
  logic [   LANES*COUNT_W-1:0] cell_seq = '0;
  logic [           LANES-1:0] cell_eop = '0;
  logic [    LANES*DATA_W-1:0] cell_data = '0;
  wire  [          ROOM_W-1:0] cell_room;
  logic                        credit_msg_valid = 1'b0;
  wire                         credit_msg_ready;
  logic [          NODE_W-1:0] credit_msg_dest = '0;
  logic [         COUNT_W-1:0] credit_msg_limit = '0;
  logic [         COUNT_W-1:0] credit_msg_base = '0;
  logic                        credit_msg_ack = 1'b0;
  logic                        credit_msg_resync = 1'b0;
  logic                        status_msg_valid = 1'b0;
  wire                         status_msg_ready;
  logic [          NODE_W-1:0] status_msg_dest = '0;
  logic [         COUNT_W-1:0] status_msg_number = '0;
  logic [         COUNT_W-1:0] status_msg_sent = '0;
  logic [       BACKLOG_W-1:0] status_msg_backlog = '0;
  logic                        status_msg_init = 1'b0;
  wire  [       NUM_LINKS-1:0] m_link_valid;
  logic [       NUM_LINKS-1:0] m_link_ready = '0;
  wire  [NUM_LINKS*LINK_W-1:0] m_link_word;
  wire  [       NUM_LINKS-1:0] link_sent;
  wire  [       NUM_LINKS-1:0] link_discarded;

  always #5 clk = ~clk;

  ick_fab_link_tx #(
      .NUM_NODES(NUM_NODES),
      .NUM_LINKS(NUM_LINKS),
      .WINDOW   (WINDOW),
      .DATA_W   (DATA_W)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_node_id       (cfg_node_id),
      .node_active       (node_active),
      .cfg_link_enable   (cfg_link_enable),
      .link_up           (link_up),
      .cell_valid        (cell_valid),
      .cell_dest         (cell_dest),
      .cell_seq          (cell_seq),
      .cell_eop          (cell_eop),
      .cell_data         (cell_data),
      .cell_room         (cell_room),
      .credit_msg_valid  (credit_msg_valid),
      .credit_msg_ready  (credit_msg_ready),
      .credit_msg_dest   (credit_msg_dest),
      .credit_msg_limit  (credit_msg_limit),
      .credit_msg_base   (credit_msg_base),
      .credit_msg_ack    (credit_msg_ack),
      .credit_msg_resync (credit_msg_resync),
      .status_msg_valid  (status_msg_valid),
      .status_msg_ready  (status_msg_ready),
      .status_msg_dest   (status_msg_dest),
      .status_msg_number (status_msg_number),
      .status_msg_sent   (status_msg_sent),
      .status_msg_backlog(status_msg_backlog),
      .status_msg_init   (status_msg_init),
      .m_link_valid      (m_link_valid),
      .m_link_ready      (m_link_ready),
      .m_link_word       (m_link_word),
      .link_sent         (link_sent),
      .link_discarded    (link_discarded)
  );

  // ===========================================================================
  // Test knobs
  // ===========================================================================
  string  test_name;
  int     run_cycles = 5000;
  int     cell_percent = 50;
  int     credit_percent = 20;
  int     status_percent = 20;
  int     ready_percent = 80;
  int     flap_percent = 0;
  int     enable_percent = 0;
  bit     full_rate = 1'b0;
  int     reset_at = -1;
  int     drop_rounds = 0;
  int     errors = 0;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // The model keeps the queue, the holding registers, the output registers
  // and the pointer, and places every cycle's items by the rule: control
  // first, then the two oldest cells, each on the next free usable link in
  // order from the pointer, which then moves past the last link used. In a
  // cycle in which the node is not active, a handshake still completes, and
  // every other word held or handed over is dropped without a count.
  int     cycle = 0;
  word_t  queue_model               [        $];
  word_t  credit_model              [        $];
  word_t  status_model              [        $];
  bit     credit_ready_model = 1'b0;
  bit     status_ready_model = 1'b0;
  bit     valid_model               [NUM_LINKS];
  word_t  word_model                [NUM_LINKS];
  bit     sent_model                [NUM_LINKS];
  bit     discarded_model           [NUM_LINKS];
  bit     link_up_model             [NUM_LINKS];
  int     pointer_model = 0;

  longint cells_written = 0;
  longint words_sent = 0;
  longint words_discarded = 0;
  longint cells_sent = 0;
  longint controls_sent = 0;
  longint full_cycles = 0;
  longint lane_pairs = 0;
  longint words_dropped = 0;
  longint old_words_seen = 0;
  int     room_low = QUEUE_DEPTH;

  function automatic int rand_range(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic word_t make_word(int kind, int dest, logic [BODY_W-1:0] body);
    word_t word = '0;
    word[1:0] = kind[1:0];
    word[2+:NODE_W] = cfg_node_id;
    word[2+NODE_W+:NODE_W] = NODE_W'(dest);
    word[HEADER_W+:BODY_W] = body;
    return word;
  endfunction

  function automatic word_t cell_word(int lane);
    logic [BODY_W-1:0] body = '0;
    body[0+:16] = cell_seq[lane*COUNT_W+:COUNT_W];
    body[16] = cell_eop[lane];
    body[17+:DATA_W] = cell_data[lane*DATA_W+:DATA_W];
    return make_word(1, int'(cell_dest[lane*NODE_W+:NODE_W]), body);
  endfunction

  function automatic word_t credit_word();
    logic [BODY_W-1:0] body = '0;
    body[0+:16] = credit_msg_limit;
    body[16+:16] = credit_msg_base;
    body[32] = credit_msg_ack;
    body[33] = credit_msg_resync;
    return make_word(2, int'(credit_msg_dest), body);
  endfunction

  function automatic word_t status_word();
    logic [BODY_W-1:0] body = '0;
    body[0+:16] = status_msg_number;
    body[16+:16] = status_msg_sent;
    body[32+:16] = status_msg_backlog;
    body[48] = status_msg_init;
    return make_word(3, int'(status_msg_dest), body);
  endfunction

  task automatic reset_model();
    queue_model.delete();
    credit_model.delete();
    status_model.delete();
    credit_ready_model = 1'b0;
    status_ready_model = 1'b0;
    pointer_model = 0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      valid_model[link]     = 1'b0;
      sent_model[link]      = 1'b0;
      discarded_model[link] = 1'b0;
      link_up_model[link]   = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Outputs against the model
  // ---------------------------------------------------------------------------
  task automatic check_outputs();
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (m_link_valid[link] !== valid_model[link]) begin
        fail($sformatf(
             "link %0d valid %0b, expected %0b", link, m_link_valid[link], valid_model[link]));
      end else if (valid_model[link] && m_link_word[link*LINK_W+:LINK_W] !== word_model[link]) begin
        fail($sformatf(
             "link %0d word %h, expected %h",
             link,
             m_link_word[link*LINK_W+:LINK_W],
             word_model[link]
             ));
      end
      if (link_sent[link] !== sent_model[link]) begin
        fail($sformatf(
             "link %0d sent pulse %0b, expected %0b", link, link_sent[link], sent_model[link]));
      end
      if (link_discarded[link] !== discarded_model[link]) begin
        fail($sformatf(
             "link %0d discard pulse %0b, expected %0b",
             link,
             link_discarded[link],
             discarded_model[link]
             ));
      end
    end
    if (cell_room !== ROOM_W'(QUEUE_DEPTH - queue_model.size())) begin
      fail($sformatf("cell_room %0d, expected %0d", cell_room, QUEUE_DEPTH - queue_model.size()));
    end
    if (credit_msg_ready !== credit_ready_model) begin
      fail($sformatf("credit_msg_ready %0b, expected %0b", credit_msg_ready, credit_ready_model));
    end
    if (status_msg_ready !== status_ready_model) begin
      fail($sformatf("status_msg_ready %0b, expected %0b", status_msg_ready, status_ready_model));
    end
  endtask

  // A word of the number held before a renumbering must never appear after it,
  // whatever the model holds
  logic [NODE_W-1:0] old_node_id;
  bit                renumbered = 1'b0;

  task automatic check_source();
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (m_link_valid[link] && renumbered) begin
        if (m_link_word[link*LINK_W+2+:NODE_W] !== cfg_node_id) begin
          old_words_seen++;
          fail($sformatf(
               "link %0d word from node %0d after the node became %0d",
               link,
               m_link_word[link*LINK_W+2+:NODE_W],
               cfg_node_id
               ));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // One cycle of the model
  // ---------------------------------------------------------------------------
  task automatic step_model();
    bit    free[NUM_LINKS];
    word_t items[$];
    int    kinds[$];
    int    placed_data = 0;
    bit    credit_taken;
    bit    status_taken;

    // Node not active: drop everything held
    if (!node_active) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        sent_model[link] = valid_model[link] && m_link_ready[link];
        discarded_model[link] = 1'b0;
        if (sent_model[link]) words_sent++;
        else if (valid_model[link]) words_dropped++;
        valid_model[link]   = 1'b0;
        link_up_model[link] = link_up[link];
      end
      words_dropped += queue_model.size() + credit_model.size() + status_model.size();
      queue_model.delete();
      credit_model.delete();
      status_model.delete();
      credit_ready_model = 1'b1;
      status_ready_model = 1'b1;
      return;
    end

    // Items of this cycle, control first
    if (credit_model.size() > 0) begin
      items.push_back(credit_model[0]);
      kinds.push_back(2);
    end
    if (status_model.size() > 0) begin
      items.push_back(status_model[0]);
      kinds.push_back(3);
    end
    for (int index = 0; index < 2 && index < queue_model.size(); index++) begin
      items.push_back(queue_model[index]);
      kinds.push_back(1);
    end

    // Link handshakes and discards
    for (int link = 0; link < NUM_LINKS; link++) begin
      bit usable = link_up_model[link] && cfg_link_enable[link];
      sent_model[link] = valid_model[link] && m_link_ready[link];
      discarded_model[link] = valid_model[link] && !m_link_ready[link] && !usable;
      free[link] = usable && (!valid_model[link] || m_link_ready[link]);
      if (sent_model[link]) words_sent++;
      if (discarded_model[link]) words_discarded++;
      if (sent_model[link] || discarded_model[link]) valid_model[link] = 1'b0;
    end

    // Placement from the pointer
    begin
      int next_item = 0;
      int last_link = -1;
      for (int offset = 0; offset < NUM_LINKS; offset++) begin
        int link = (pointer_model + offset) % NUM_LINKS;
        if (free[link] && next_item < items.size()) begin
          valid_model[link] = 1'b1;
          word_model[link]  = items[next_item];
          if (kinds[next_item] == 1) begin
            placed_data++;
            cells_sent++;
          end else begin
            controls_sent++;
          end
          next_item++;
          last_link = link;
        end
      end
      if (last_link >= 0) pointer_model = (last_link + 1) % NUM_LINKS;
      credit_taken = (items.size() > 0 && kinds[0] == 2 && next_item > 0);
      status_taken = 1'b0;
      for (int index = 0; index < next_item; index++) begin
        if (kinds[index] == 3) status_taken = 1'b1;
      end
    end
    if (credit_taken) void'(credit_model.pop_front());
    if (status_taken) void'(status_model.pop_front());
    repeat (placed_data) void'(queue_model.pop_front());

    // Writes at the end of the cycle
    if (credit_msg_valid && credit_ready_model) credit_model.push_back(credit_word());
    if (status_msg_valid && status_ready_model) status_model.push_back(status_word());
    credit_ready_model = (credit_model.size() < HOLD_DEPTH);
    status_ready_model = (status_model.size() < HOLD_DEPTH);
    if (cell_valid == 2'b11) lane_pairs++;
    for (int lane = 0; lane < LANES; lane++) begin
      if (cell_valid[lane]) begin
        queue_model.push_back(cell_word(lane));
        cells_written++;
      end
    end
    if (queue_model.size() > QUEUE_DEPTH) fail("model queue overflow: cells above cell_room");

    for (int link = 0; link < NUM_LINKS; link++) link_up_model[link] = link_up[link];
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus for the next cycle
  // ---------------------------------------------------------------------------
  task automatic drive_inputs();
    int room = QUEUE_DEPTH - queue_model.size();
    int cells = 0;
    logic [LANES-1:0] valid_next = '0;

    if (rst_n) begin
      if (full_rate) cells = 2;
      else for (int lane = 0; lane < LANES; lane++) cells += (rand_range(1, 100) <= cell_percent);
    end
    if (cells > room) cells = room;
    if (full_rate && rst_n && cells < 2) fail($sformatf("cell_room %0d stops a lane", room));
    if (cells == 2) valid_next = 2'b11;
    else if (cells == 1) valid_next = (rand_range(0, 1) == 1) ? 2'b10 : 2'b01;
    cell_valid <= valid_next;
    for (int lane = 0; lane < LANES; lane++) begin
      cell_dest[lane*NODE_W+:NODE_W]  <= NODE_W'($urandom);
      cell_seq[lane*COUNT_W+:COUNT_W] <= COUNT_W'($urandom);
      cell_eop[lane]                  <= 1'($urandom);
      cell_data[lane*DATA_W+:DATA_W]  <= DATA_W'({$urandom, $urandom});
    end

    // A message is held until it is taken
    if (!credit_msg_valid || credit_msg_ready) begin
      credit_msg_valid  <= (rand_range(1, 100) <= credit_percent);
      credit_msg_dest   <= NODE_W'($urandom);
      credit_msg_limit  <= COUNT_W'($urandom);
      credit_msg_base   <= COUNT_W'($urandom);
      credit_msg_ack    <= 1'($urandom);
      credit_msg_resync <= 1'($urandom);
    end
    if (!status_msg_valid || status_msg_ready) begin
      status_msg_valid   <= (rand_range(1, 100) <= status_percent);
      status_msg_dest    <= NODE_W'($urandom);
      status_msg_number  <= COUNT_W'($urandom);
      status_msg_sent    <= COUNT_W'($urandom);
      status_msg_backlog <= BACKLOG_W'($urandom);
      status_msg_init    <= 1'($urandom);
    end

    for (int link = 0; link < NUM_LINKS; link++) begin
      m_link_ready[link] <= (rand_range(1, 100) <= ready_percent);
      if (rand_range(1, 1000) <= flap_percent) link_up[link] <= ~link_up[link];
      if (rand_range(1, 1000) <= enable_percent) cfg_link_enable[link] <= ~cfg_link_enable[link];
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_model();
    end else begin
      check_outputs();
      check_source();
      if (full_rate) begin
        if (QUEUE_DEPTH - queue_model.size() < room_low)
          room_low = QUEUE_DEPTH - queue_model.size();
        full_cycles++;
      end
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
        cell_percent = 30;
        credit_percent = 10;
        status_percent = 10;
        ready_percent = 100;
        run_cycles = 2000;
      end
      "random": begin
        cell_percent   = 60;
        credit_percent = 30;
        status_percent = 30;
        ready_percent  = 60;
        flap_percent   = 5;
        enable_percent = 3;
      end
      "backpressure": begin
        cell_percent   = 90;
        credit_percent = 60;
        status_percent = 60;
        ready_percent  = 25;
      end
      "full_rate": begin
        full_rate = 1'b1;
        credit_percent = 100;
        status_percent = 100;
        ready_percent = 100;
      end
      "link_down": begin
        cell_percent   = 70;
        credit_percent = 30;
        status_percent = 30;
        ready_percent  = 40;
        flap_percent   = 40;
      end
      "link_disable": begin
        cell_percent   = 70;
        credit_percent = 30;
        status_percent = 30;
        ready_percent  = 40;
        enable_percent = 40;
      end
      "node_drop": begin
        cell_percent = 70;
        credit_percent = 40;
        status_percent = 40;
        ready_percent = 60;
        run_cycles = 300;
        drop_rounds = 8;
      end
      "reset_mid": begin
        cell_percent = 70;
        credit_percent = 40;
        status_percent = 40;
        ready_percent = 50;
        flap_percent = 5;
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

    // Rounds of stalled links, a drop of the node and a new node number.
    // Messages and cells are still offered while the node is not active.
    for (int round = 0; round < drop_rounds; round++) begin
      int stall;
      int inactive;

      stall = rand_range(20, 40);
      inactive = rand_range(1, 30);
      ready_percent = 0;
      cell_percent = 90;
      credit_percent = 70;
      status_percent = 70;
      repeat (stall) @(posedge clk);
      if (m_link_valid != '1 || cell_room != 0 || credit_msg_ready || status_msg_ready) begin
        fail("link transmit not full before the drop");
      end

      // Odd rounds let some links take their word in the last cycles. Every
      // fourth round disables one link in the cycle of the drop, and the
      // round after it takes one link down a cycle earlier, so that the link
      // is not usable in that cycle either way.
      if (round % 2 == 1) ready_percent = 50;
      if (round % 4 == 3) begin
        link_up[rand_range(0, NUM_LINKS-1)] <= 1'b0;
        @(posedge clk);
      end
      if (round % 4 == 2) cfg_link_enable[rand_range(0, NUM_LINKS-1)] <= 1'b0;
      node_active <= 1'b0;
      @(posedge clk);
      ready_percent = 0;
      link_up <= '1;
      cfg_link_enable <= '1;
      repeat (inactive) @(posedge clk);
      if (m_link_valid != '0) fail("a link word is still valid while the node is not active");

      old_node_id = cfg_node_id;
      cfg_node_id <= NODE_W'(old_node_id + rand_range(1, NUM_NODES - 1));
      @(posedge clk);
      renumbered = 1'b1;
      node_active <= 1'b1;
      ready_percent = 80;
      repeat (rand_range(20, 60)) @(posedge clk);
    end

    // Drain with every link up, enabled and ready
    cell_percent = 0;
    credit_percent = 0;
    status_percent = 0;
    ready_percent = 100;
    flap_percent = 0;
    enable_percent = 0;
    full_rate = 1'b0;
    link_up <= '1;
    cfg_link_enable <= '1;
    repeat (40) @(posedge clk);
    if (queue_model.size() != 0 || credit_model.size() != 0 || status_model.size() != 0 ||
        m_link_valid != '0) begin
      fail("words left after the drain");
    end

    $display("cells written %0d, sent on links %0d, control words %0d", cells_written, cells_sent,
             controls_sent);
    $display("link words sent %0d, discarded %0d, lane pairs %0d", words_sent, words_discarded,
             lane_pairs);
    if (drop_rounds > 0) begin
      $display("words dropped with the node %0d, old words seen %0d", words_dropped,
               old_words_seen);
      if (words_dropped == 0) fail("no word was dropped with the node");
    end
    if (words_sent == 0) fail("no word was sent");
    if ((test_name == "link_down" || test_name == "link_disable") && words_discarded == 0) begin
      fail("no word was discarded");
    end
    if (test_name == "full_rate") begin
      $display("full rate: lowest cell_room %0d over %0d cycles", room_low, full_cycles);
      if (lane_pairs < full_cycles - 10) fail("both lanes did not write on every cycle");
    end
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
