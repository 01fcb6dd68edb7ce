// =============================================================================
// ick_core_formal.sv : whole-block cell ownership proof harness
// =============================================================================
`include "ick_defs.vh"

module ick_core_formal #(
    parameter DEQ_BOUND = 30
) (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] s_enq_valid,
    input wire [3:0] s_enq_length,
    input wire [3:0] s_enq_dest,
    input wire [1:0] s_enq_src_port,
    input wire [1:0] m_grant_ready,
    input wire [1:0] s_credit
);

  // ---------------------------------------------------------------------------
  // Geometry under proof
  // ---------------------------------------------------------------------------
  localparam NUM_PORTS     = 2;
  localparam NUM_CLASSES   = 1;
  localparam NUM_CELLS     = 8;
  localparam MAX_PKT_CELLS = 3;
  localparam DESC_PER_POOL = 8;
  localparam CELL_W        = 3;
  localparam COUNT_W       = 4;
  localparam LEN_W         = 2;
  localparam TAG_W         = `ICK_TAG_W;
  localparam CAUSE_W       = `ICK_CAUSE_W;
  localparam MIN_RESET     = 4;
  localparam L             = `ICK_LANES;

  // ---------------------------------------------------------------------------
  // Block under proof
  // ---------------------------------------------------------------------------
  // The register unit is read from ick_registers_fixed.v, which holds the
  // reset configuration (complete sharing of every cell) and leaves the APB
  // port idle.
  wire [L-1:0]                   s_enq_ready;
  wire [L-1:0]                   m_dec_valid;
  wire [L*TAG_W-1:0]             m_dec_tag;
  wire [L*NUM_PORTS-1:0]         m_dec_admit;
  wire [L*NUM_PORTS*CAUSE_W-1:0] m_dec_cause;
  wire [L-1:0]                   m_grant_valid;
  wire [L*TAG_W-1:0]             m_grant_tag;
  wire [L*CELL_W-1:0]            m_grant_cell;
  wire [L-1:0]                   m_grant_first;
  wire [L-1:0]                   m_grant_last;
  wire [L-1:0]                   m_deq_valid;
  wire [L-1:0]                   m_deq_port;
  wire [L-1:0]                   m_deq_class;
  wire [L*CELL_W-1:0]            m_deq_cell;
  wire [L-1:0]                   m_deq_sop;
  wire [L-1:0]                   m_deq_eop;
  wire [NUM_PORTS-1:0]           m_pause;
  wire [31:0]                    s_apb_prdata;
  wire                           s_apb_pready;
  wire                           s_apb_pslverr;

  ick_tm #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .pclk          (clk),
      .presetn       (1'b1),
      .s_enq_valid   (s_enq_valid),
      .s_enq_ready   (s_enq_ready),
      .s_enq_tag     ({(L * TAG_W) {1'b0}}),
      .s_enq_length  (s_enq_length),
      .s_enq_dest    (s_enq_dest),
      .s_enq_class   ({L{1'b0}}),
      .s_enq_src_port(s_enq_src_port),
      .s_enq_src_prio({L{1'b0}}),
      .m_dec_valid   (m_dec_valid),
      .m_dec_tag     (m_dec_tag),
      .m_dec_admit   (m_dec_admit),
      .m_dec_cause   (m_dec_cause),
      .m_grant_valid (m_grant_valid),
      .m_grant_ready (m_grant_ready),
      .m_grant_tag   (m_grant_tag),
      .m_grant_cell  (m_grant_cell),
      .m_grant_first (m_grant_first),
      .m_grant_last  (m_grant_last),
      .m_deq_valid   (m_deq_valid),
      .m_deq_port    (m_deq_port),
      .m_deq_class   (m_deq_class),
      .m_deq_cell    (m_deq_cell),
      .m_deq_sop     (m_deq_sop),
      .m_deq_eop     (m_deq_eop),
      .s_credit      (s_credit),
      .m_pause       (m_pause),
      .s_apb_psel    (1'b0),
      .s_apb_penable (1'b0),
      .s_apb_pwrite  (1'b0),
      .s_apb_paddr   (16'd0),
      .s_apb_pwdata  (32'd0),
      .s_apb_pstrb   (4'd0),
      .s_apb_pprot   (3'd0),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pready  (s_apb_pready),
      .s_apb_pslverr (s_apb_pslverr)
  );

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  ick_core_checker #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL),
      .DEQ_BOUND    (DEQ_BOUND)
  ) u_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_enq_valid   (s_enq_valid),
      .s_enq_ready   (s_enq_ready),
      .s_enq_length  (s_enq_length),
      .s_enq_class   ({L{1'b0}}),
      .m_dec_valid   (m_dec_valid),
      .m_dec_admit   (m_dec_admit),
      .m_grant_valid (m_grant_valid),
      .m_grant_ready (m_grant_ready),
      .m_grant_cell  (m_grant_cell),
      .m_grant_first (m_grant_first),
      .m_grant_last  (m_grant_last),
      .m_deq_valid   (m_deq_valid),
      .m_deq_port    (m_deq_port),
      .m_deq_class   (m_deq_class),
      .m_deq_cell    (m_deq_cell),
      .m_deq_sop     (m_deq_sop),
      .m_deq_eop     (m_deq_eop),
      .s_credit      (s_credit),
      .obs_free_cells(dut.obs_free_cells),
      .init_done     (dut.init_done)
  );

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  reg       started = 1'b0;
  reg [2:0] reset_age = 3'd0;

  always @(posedge clk) begin
    started   <= 1'b1;
    reset_age <= rst_n ? 3'd0 : (reset_age == MIN_RESET) ? reset_age : reset_age + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  reg  [L-1:0]           enq_waiting = {L{1'b0}};
  reg  [L*(LEN_W+2)-1:0] enq_held;
  reg                    rst_n_d1 = 1'b0;

  wire [L*(LEN_W+2)-1:0] enq_fields =
      {s_enq_src_port[1], s_enq_dest[3:2], s_enq_length[3:2],
       s_enq_src_port[0], s_enq_dest[1:0], s_enq_length[1:0]};

  always @(posedge clk) begin
    rst_n_d1    <= rst_n;
    enq_waiting <= s_enq_valid & ~s_enq_ready;
    enq_held    <= enq_fields;
  end

  // Packets taken per lane, modulo 4 on lane 0 and 3 on lane 1
  reg [1:0] packet_0 = 2'd0;
  reg [1:0] packet_1 = 2'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      packet_0 <= 2'd0;
      packet_1 <= 2'd0;
    end else begin
      if (s_enq_valid[0] && s_enq_ready[0]) packet_0 <= packet_0 + 2'd1;
      if (s_enq_valid[1] && s_enq_ready[1]) packet_1 <= (packet_1 == 2'd2) ? 2'd0 : packet_1 + 2'd1;
    end
  end

  always @(*) begin
    // Reset from the first cycle, each assertion held for the minimum
    if (!started) assume (!rst_n);
    if (reset_age != 0 && reset_age < MIN_RESET) assume (!rst_n);
`ifdef ICK_CORE_TURNS
    // Fixed traffic for the reuse cover. Lane 0 sends packets of 3, 2, 2
    // and 1 cells to port 0 in turn, and lane 1 packets of 3, 2 and 1 cells
    // to port 1.
    if (reset_age == MIN_RESET || rst_n_d1) assume (rst_n);
    assume (s_enq_valid == 2'b11);
    assume (s_enq_dest == 4'b1001);
    assume (s_enq_length[1:0] == ((packet_0 == 2'd0) ? 2'd3 : (packet_0 == 2'd3) ? 2'd1 : 2'd2));
    assume (s_enq_length[3:2] == 2'd3 - packet_1);
    assume (s_enq_src_port == 2'b00);
    assume (m_grant_ready == 2'b11);
    assume (s_credit == 2'b11);
`endif

    // A waiting descriptor holds through the cycle after
    if (rst_n && rst_n_d1 && enq_waiting[0])
      assume (s_enq_valid[0] && enq_fields[0+:LEN_W+2] == enq_held[0+:LEN_W+2]);
    if (rst_n && rst_n_d1 && enq_waiting[1])
      assume (s_enq_valid[1] && enq_fields[LEN_W+2+:LEN_W+2] == enq_held[LEN_W+2+:LEN_W+2]);
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  wire              live       = u_checker.live;
  wire [L-1:0]      grant_fire = m_grant_valid & m_grant_ready;
  wire [CELL_W-1:0] deq_cell_0 = m_deq_cell[0+:CELL_W];
  wire [CELL_W-1:0] deq_cell_1 = m_deq_cell[CELL_W+:CELL_W];

  // Pointers that have been released once, and cells stored for both ports
  reg [NUM_CELLS-1:0] returned;
  reg [NUM_CELLS-1:0] both_ports;

  // Releases of each pointer, counted up to three
  reg [2*NUM_CELLS-1:0] turns;
  reg [NUM_CELLS-1:0]   released;
  reg [NUM_CELLS-1:0]   three_turns;

  always @(*) begin
    integer pointer;
    for (pointer = 0; pointer < NUM_CELLS; pointer = pointer + 1) begin
      released[pointer] =
          (u_checker.release_d2[0] && u_checker.release_cell_d2[0+:CELL_W] == pointer) ||
          (u_checker.release_d2[1] && u_checker.release_cell_d2[CELL_W+:CELL_W] == pointer);
      three_turns[pointer] = (turns[2*pointer+:2] == 2'd3);
    end
  end

  // Whole packets in queue 0, counted at their last grant and last departure
  reg  [3:0]          queue_length;
  wire [1:0]          appended = grant_fire & m_grant_last &
                                 {u_checker.cur_dest[NUM_PORTS], u_checker.cur_dest[0]};
  wire [1:0]          departed;
  wire [1:0]          last_copy = u_checker.deq_done;

  assign departed[0] = m_deq_valid[0] && m_deq_eop[0] && m_deq_port[0] == 1'b0;
  assign departed[1] = m_deq_valid[1] && m_deq_eop[1] && m_deq_port[1] == 1'b0;

  always @(posedge clk) begin
    integer pointer;
    if (!live) begin
      returned     <= {NUM_CELLS{1'b0}};
      both_ports   <= {NUM_CELLS{1'b0}};
      turns        <= {(2 * NUM_CELLS) {1'b0}};
      queue_length <= 4'd0;
    end else begin
      for (pointer = 0; pointer < NUM_CELLS; pointer = pointer + 1)
        if (released[pointer] && !three_turns[pointer])
          turns[2*pointer+:2] <= turns[2*pointer+:2] + 2'd1;
      if (u_checker.release_d2[0]) returned[u_checker.release_cell_d2[0+:CELL_W]] <= 1'b1;
      if (u_checker.release_d2[1]) returned[u_checker.release_cell_d2[CELL_W+:CELL_W]] <= 1'b1;
      if (grant_fire[0]) both_ports[m_grant_cell[0+:CELL_W]] <= &u_checker.cur_dest[1:0];
      if (grant_fire[1]) both_ports[m_grant_cell[CELL_W+:CELL_W]] <= &u_checker.cur_dest[3:2];
      queue_length <= queue_length + appended[0] + appended[1] - departed[0] - departed[1];
    end
  end

  c_init_done :
  cover property (@(posedge clk) live);

  c_regrant :
  cover property (@(posedge clk) live && grant_fire[0] && returned[m_grant_cell[0+:CELL_W]]);

  c_queue_both_lanes :
  cover property (@(posedge clk) live && queue_length == 0 && (&appended));

  c_queue_emptied :
  cover property (@(posedge clk) live && queue_length == 1 && departed != 0 && appended == 0);

  c_both_ports :
  cover property (@(posedge clk)
      live && ((last_copy[0] && both_ports[deq_cell_0]) || (last_copy[1] && both_ports[deq_cell_1])));

  c_both_lanes :
  cover property (@(posedge clk) live && (&m_deq_valid));

  c_three_turns :
  cover property (@(posedge clk) live && (&three_turns));

endmodule
