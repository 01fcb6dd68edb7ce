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
  wire [NUM_PORTS*`ICK_CREDIT_W-1:0] port_credit = {
      dut.u_egress.g_port[1].u_port.credit_reg, dut.u_egress.g_port[0].u_port.credit_reg};

  ick_core_checker #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL),
      .DEQ_BOUND    (DEQ_BOUND),
      .STREAM_CHECKS(1)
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
      .port_credit   (port_credit),
      .cfg_quantum   (dut.cfg_quantum),
      .obs_free_cells(dut.obs_free_cells),
      .init_done     (dut.init_done),
      .deq_copies    (dut.deq_copies),
      .rel_valid     (dut.rel_valid),
      .rel_last      (dut.rel_last),
      .rel_cell      (dut.rel_cell)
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

`ifdef ICK_CORE_COMPOSE
  // ===========================================================================
  // Composition
  // ===========================================================================
  // Tasks that prove a property without a bound start their induction step
  // from any state, so the block's own registers are tied to the model here.
  // These invariants name internal registers and the flop model of the RAM,
  // which exist only in this harness, so they are not bound in simulation.
  localparam INDEX_W   = CELL_W - 2;
  localparam BANKS     = `ICK_BANKS;
  localparam OUT_DEPTH = 4;
  localparam PLACE_W   = 4;
  localparam COPY_BITS  = 2;

  // One reset. A later reset restarts every unit from a state that the
  // first reset can also start from, because every register without a reset
  // value is free in the first cycle.
  always @(*) if (reset_age == MIN_RESET || rst_n_d1) assume (rst_n);

  wire run = started && rst_n_d1;

  // ---------------------------------------------------------------------------
  // Neighbour assumptions
  // ---------------------------------------------------------------------------
  // Each is proved as an assertion in another task. It is taken one cycle
  // late, so no task relies on the cycle it proves, and the tasks together
  // are sound by induction over cycles.
  wire [CELL_W-1:0] rel_cell_0 = dut.rel_cell[0+:CELL_W];
  wire [CELL_W-1:0] rel_cell_1 = dut.rel_cell[CELL_W+:CELL_W];

  wire release_model = u_checker.release_matched;
  wire deq_owned   = u_checker.live ? ((!m_deq_valid[0] || u_checker.deq_owned[0]) &&
                                        (!m_deq_valid[1] || u_checker.deq_owned[1])) :
                                       (!run || m_deq_valid == 2'b00);
  wire deq_differ  = !u_checker.live || !(&m_deq_valid) || (m_deq_port[0] != m_deq_port[1]);
  wire records_live = !run || (dut.rec_valid == 2'b00) || dut.init_done;

  reg release_model_d1 = 1'b1;
  reg deq_owned_d1     = 1'b1;
  reg deq_differ_d1    = 1'b1;
  reg records_live_d1  = 1'b1;

  always @(posedge clk) begin
    release_model_d1 <= !run || release_model;
    deq_owned_d1     <= deq_owned;
    deq_differ_d1    <= deq_differ;
    records_live_d1  <= records_live;
  end

  wire deq_banks_differ = !u_checker.live || u_checker.deq_banks_apart;
  wire deq_copies_model = !u_checker.live || (&u_checker.copies_known);

  a_records_live :
  assert property (@(posedge clk) !started || records_live);

  a_init_deq_quiet :
  assert property (@(posedge clk) !run || u_checker.live || m_deq_valid == 2'b00);

  wire grant_free = !u_checker.live ||
      (!(m_grant_valid[0] && u_checker.grant_held[0]) && !(m_grant_valid[1] && u_checker.grant_held[1]) &&
       !((&m_grant_valid) && m_grant_cell[0+:CELL_W] == m_grant_cell[CELL_W+:CELL_W]));
  reg grant_free_d1       = 1'b1;
  reg deq_copies_model_d1 = 1'b1;
  reg deq_banks_differ_d1 = 1'b1;

  always @(posedge clk) begin
    grant_free_d1       <= grant_free;
    deq_copies_model_d1 <= deq_copies_model;
    deq_banks_differ_d1 <= deq_banks_differ;
  end

`ifdef ICK_CORE_RELEASE
  always @(*) begin
    assume (grant_free_d1);
    assume (deq_owned_d1);
    assume (deq_differ_d1);
    assume (deq_copies_model_d1);
    assume (deq_banks_differ_d1);
  end
`endif

`ifdef ICK_CORE_GRANTS
  // Cells admitted within the buffer, from the same cycle. Its own proof
  // takes nothing from this task.
  always @(*) assume (!u_checker.live || u_checker.admitted_cells <= NUM_CELLS);
`endif

  wire grants_owed = !run || !u_checker.live ||
      (g_owed[0].owed_ok && g_owed[1].owed_ok &&
       (!u_checker.grant_fire[0] || (u_checker.current[0] && u_checker.grant_framed[0])) &&
       (!u_checker.grant_fire[1] || (u_checker.current[1] && u_checker.grant_framed[1])));
  wire model_ok = !u_checker.live ||
      (u_checker.held_total == u_checker.held_count && u_checker.copies_match &&
       u_checker.releases_held && u_checker.releases_distinct);
  reg grants_owed_d1 = 1'b1;
  reg model_ok_d1    = 1'b1;

  always @(posedge clk) begin
    grants_owed_d1 <= grants_owed;
    model_ok_d1    <= model_ok;
  end

`ifdef ICK_CORE_CELLS
  always @(*) begin
    assume (release_model_d1);
    assume (grants_owed_d1);
    assume (model_ok_d1);
  end
`endif

`ifdef ICK_CORE_FREE
  always @(*) begin
    assume (release_model_d1);
    assume (deq_owned_d1);
    assume (deq_differ_d1);
    assume (records_live_d1);
  end
`endif

  // ---------------------------------------------------------------------------
  // Reset and initialization
  // ---------------------------------------------------------------------------
  reg held_none;

  always @(*) begin
    integer pointer;
    held_none = (u_checker.held_count == 0);
    for (pointer = 0; pointer < NUM_CELLS; pointer = pointer + 1)
      if (u_checker.held[pointer]) held_none = 1'b0;
  end

  wire engines_idle =
      !dut.u_free_cells.g_lane[0].u_engine.grant_valid_reg &&
      !dut.u_free_cells.g_lane[1].u_engine.grant_valid_reg &&
      dut.u_free_cells.g_lane[0].u_engine.rec_count_reg == 0 &&
      dut.u_free_cells.g_lane[1].u_engine.rec_count_reg == 0 &&
      dut.u_free_cells.g_lane[0].u_engine.first_due_reg &&
      dut.u_free_cells.g_lane[1].u_engine.first_due_reg;

  a_unit_resets :
  assert property (@(posedge clk) !started ||
      (u_checker.armed &&
       dut.admission_rst_n_reg == rst_n_d1 && dut.free_cells_rst_n_reg == rst_n_d1 &&
       dut.multicast_rst_n_reg == rst_n_d1 && dut.queue_manager_rst_n_reg == rst_n_d1 &&
       dut.egress_rst_n_reg == rst_n_d1 && (rst_n || !rst_n_d1)));

  a_reset_empty :
  assert property (@(posedge clk) !started || rst_n_d1 ||
      (held_none && u_checker.release_d1 == 0 && u_checker.release_d2 == 0));

  a_init_model :
  assert property (@(posedge clk) !run || dut.init_done ||
      (held_none && u_checker.release_d1 == 0 && u_checker.release_d2 == 0));

  a_init_engines :
  assert property (@(posedge clk) !run || dut.init_done || engines_idle);

  // ---------------------------------------------------------------------------
  // Free banks
  // ---------------------------------------------------------------------------
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank_state
      wire [INDEX_W:0] fresh     = dut.u_free_cells.g_bank[bank].u_bank.fresh_reg;
      wire [2:0]       out_count = dut.u_free_cells.g_bank[bank].u_bank.out_count_reg;
      wire [1:0]       stored    = dut.u_free_cells.g_bank[bank].u_bank.stored_reg;
      wire             pending   = dut.u_free_cells.g_bank[bank].u_bank.read_pending_reg;

      a_bank_state :
      assert property (@(posedge clk) !run ||
          (fresh <= (1 << INDEX_W) && stored <= 1 && out_count + {pending, 1'b0} <= OUT_DEPTH));
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Pointer places
  // ---------------------------------------------------------------------------
  // Every pointer is in exactly one place: held in the model, on a grant
  // stream, or in its bank as a fresh pointer, an out entry, the hold
  // register, a pending read or the stored pair.
  genvar pointer;
  generate
    for (pointer = 0; pointer < NUM_CELLS; pointer = pointer + 1) begin : g_place
      localparam               BANK  = pointer % BANKS;
      localparam [INDEX_W-1:0] INDEX = pointer / BANKS;

      wire [INDEX_W:0]     fresh      = dut.u_free_cells.g_bank[BANK].u_bank.fresh_reg;
      wire [2:0]           out_count  = dut.u_free_cells.g_bank[BANK].u_bank.out_count_reg;
      wire [1:0]           stored     = dut.u_free_cells.g_bank[BANK].u_bank.stored_reg;
      wire                 pending    = dut.u_free_cells.g_bank[BANK].u_bank.read_pending_reg;
      wire                 hold       = dut.u_free_cells.g_bank[BANK].u_bank.hold_valid_reg;
      wire [INDEX_W-1:0]   hold_index = dut.u_free_cells.g_bank[BANK].u_bank.hold_index_reg;
      wire [2*INDEX_W-1:0] read_data  = dut.u_free_cells.g_bank[BANK].u_bank.u_pairs.g_flops.rd_data_reg;
      wire [2*INDEX_W-1:0] pair       = dut.u_free_cells.g_bank[BANK].u_bank.u_pairs.g_flops.mem[0];
      wire                 grant_0    = dut.u_free_cells.g_lane[0].u_engine.grant_valid_reg &&
                                        (dut.u_free_cells.g_lane[0].u_engine.grant_cell_reg == pointer);
      wire                 grant_1    = dut.u_free_cells.g_lane[1].u_engine.grant_valid_reg &&
                                        (dut.u_free_cells.g_lane[1].u_engine.grant_cell_reg == pointer);
      reg  [PLACE_W-1:0]   places;
      integer              slot;

      always @(*) begin
        places = {{(PLACE_W - 1) {1'b0}}, u_checker.held[pointer]} +
                 {{(PLACE_W - 1) {1'b0}}, grant_0} + {{(PLACE_W - 1) {1'b0}}, grant_1} +
                 {{(PLACE_W - 1) {1'b0}}, !fresh[INDEX_W] && (INDEX >= fresh[INDEX_W-1:0])} +
                 {{(PLACE_W - 1) {1'b0}}, hold && (hold_index == INDEX)} +
                 {{(PLACE_W - 1) {1'b0}}, pending && (read_data[0+:INDEX_W] == INDEX)} +
                 {{(PLACE_W - 1) {1'b0}}, pending && (read_data[INDEX_W+:INDEX_W] == INDEX)} +
                 {{(PLACE_W - 1) {1'b0}}, (stored != 0) && (pair[0+:INDEX_W] == INDEX)} +
                 {{(PLACE_W - 1) {1'b0}}, (stored != 0) && (pair[INDEX_W+:INDEX_W] == INDEX)};
        for (slot = 0; slot < OUT_DEPTH; slot = slot + 1)
          places = places + {{(PLACE_W - 1) {1'b0}},
              (slot < out_count) && (dut.u_free_cells.g_bank[BANK].u_bank.out_index_reg[slot] == INDEX)};
      end

      a_one_place :
      assert property (@(posedge clk) !run || places == 1);
    end
  endgenerate

  a_free_count :
  assert property (@(posedge clk) !run || dut.u_free_cells.held_cells == dut.obs_free_cells);

  genvar lane;

  // ---------------------------------------------------------------------------
  // Admission stages
  // ---------------------------------------------------------------------------
  // Each stage holds the length the model carries for the same descriptor,
  // and a record leaves exactly for a decision that admits at some port.
  wire [L-1:0]       acc_valid  = dut.u_admission.acc_valid_reg;
  wire [L-1:0]       snap_valid = dut.u_admission.snap_valid_reg;
  wire [L-1:0]       dec_valid  = dut.u_admission.dec_valid_reg;
  wire [L-1:0]       drop_valid = dut.u_admission.drop_valid_reg;
  wire [L-1:0]       rec_valid  = dut.u_admission.rec_valid_reg;
  wire [L-1:0]       out_valid  = dut.u_admission.out_valid_reg;
  wire [L*LEN_W-1:0] acc_length = dut.u_admission.acc_length_reg;
  wire [L*LEN_W-1:0] snap_length = dut.u_admission.snap_length_reg;
  wire [L*LEN_W-1:0] dec_length = dut.u_admission.dec_length_reg;
  wire [L*LEN_W-1:0] rec_length = dut.u_admission.rec_length_reg;
  wire [L*2-1:0]     rec_dest   = dut.u_admission.rec_dest_reg;
  wire [L*2-1:0]     out_admit  = dut.u_admission.out_admit_reg;
  wire [L*LEN_W-1:0] model_d1   = {u_checker.enq_d1[LEN_W+2+:LEN_W], u_checker.enq_d1[1+:LEN_W]};
  wire [L*LEN_W-1:0] model_d2   = {u_checker.enq_d2[LEN_W+2+:LEN_W], u_checker.enq_d2[1+:LEN_W]};
  wire [L*LEN_W-1:0] model_d3   = {u_checker.enq_d3[LEN_W+2+:LEN_W], u_checker.enq_d3[1+:LEN_W]};
  wire [L*LEN_W-1:0] model_d4   = {u_checker.enq_d4[LEN_W+2+:LEN_W], u_checker.enq_d4[1+:LEN_W]};
  reg  [L-1:0]       stages_ok;

  always @(*) begin
    integer i;
    for (i = 0; i < L; i = i + 1)
      stages_ok[i] =
          (!acc_valid[i] || acc_length[i*LEN_W+:LEN_W] == model_d1[i*LEN_W+:LEN_W]) &&
          (!snap_valid[i] || snap_length[i*LEN_W+:LEN_W] == model_d2[i*LEN_W+:LEN_W]) &&
          (!dec_valid[i] || dec_length[i*LEN_W+:LEN_W] == model_d3[i*LEN_W+:LEN_W]) &&
          (!drop_valid[i] || rec_length[i*LEN_W+:LEN_W] == model_d4[i*LEN_W+:LEN_W]) &&
          (!dut.u_admission.snap_ok_reg[i] || snap_length[i*LEN_W+:LEN_W] != 0) &&
          (!dut.u_admission.dec_ok_reg[i] || dec_length[i*LEN_W+:LEN_W] != 0) &&
          rec_valid[i] == (drop_valid[i] && rec_dest[i*2+:2] != 2'b00) &&
          (!rec_valid[i] || rec_length[i*LEN_W+:LEN_W] != 0) &&
          (dut.init_done || !(acc_valid[i] || snap_valid[i] || dec_valid[i] || drop_valid[i] || out_valid[i]));
  end

  a_admission_stages :
  assert property (@(posedge clk) !run || (&stages_ok));

  // ---------------------------------------------------------------------------
  // Buffer count
  // ---------------------------------------------------------------------------
  // The admission count runs ahead of the model by the records of the two
  // stages after the decision, and it never passes the buffer.
  wire [COUNT_W-1:0] buffer_used  = dut.u_admission.u_decide.buffer_used_reg;
  wire [11:0]        buffer_limit = dut.u_admission.dec_buffer_limit_reg;
  wire [5:0]         after_limit  = dut.u_admission.dec_buffer_limit_after_reg;
  wire [5:0]         room_0       = NUM_CELLS - dec_length[0+:LEN_W];
  wire [5:0]         room_1       = NUM_CELLS - dec_length[LEN_W+:LEN_W];
  wire [5:0]         room_both    = NUM_CELLS - dec_length[0+:LEN_W] - dec_length[LEN_W+:LEN_W];
  wire [L*LEN_W-1:0] shown_lengths = {u_checker.enq_d5[LEN_W+2+:LEN_W], u_checker.enq_d5[1+:LEN_W]};
  wire [6:0]         in_stages =
      (rec_valid[0] ? rec_length[0+:LEN_W] : 2'd0) + (rec_valid[1] ? rec_length[LEN_W+:LEN_W] : 2'd0) +
      ((out_valid[0] && out_admit[0+:2] != 0) ? shown_lengths[0+:LEN_W] : 2'd0) +
      ((out_valid[1] && out_admit[2+:2] != 0) ? shown_lengths[LEN_W+:LEN_W] : 2'd0);
  wire [7:0]         model_cells  = u_checker.admitted_cells + in_stages;

  a_buffer_count :
  assert property (@(posedge clk) !run ||
      (buffer_used <= NUM_CELLS &&
       buffer_limit == {room_1, room_0} && after_limit == room_both &&
       (!u_checker.live || model_cells == buffer_used) &&
       (u_checker.live || buffer_used == in_stages)));

  // ---------------------------------------------------------------------------
  // Grant engines
  // ---------------------------------------------------------------------------
  // The packets a lane still owes are the model's list, then the decision
  // shown in this cycle, whose record reached the engine a cycle earlier. In
  // the engine they are the packet being granted, then its stored records.
  generate
    for (lane = 0; lane < L; lane = lane + 1) begin : g_owed
      localparam DEPTH = NUM_CELLS;

      wire               first_due  = dut.u_free_cells.g_lane[lane].u_engine.first_due_reg;
      wire               last_due   = dut.u_free_cells.g_lane[lane].u_engine.last_due_reg;
      wire [LEN_W-1:0]   remaining  = dut.u_free_cells.g_lane[lane].u_engine.remaining_reg;
      wire               granting   = dut.u_free_cells.g_lane[lane].u_engine.grant_valid_reg;
      wire               grant_first = dut.u_free_cells.g_lane[lane].u_engine.grant_first_reg;
      wire               grant_last = dut.u_free_cells.g_lane[lane].u_engine.grant_last_reg;
      wire [4:0]         records    = dut.u_free_cells.g_lane[lane].u_engine.rec_count_reg;
      wire [3:0]         record_rd  = dut.u_free_cells.g_lane[lane].u_engine.rec_rd_ptr_reg;
      wire [3:0]         record_wr  = dut.u_free_cells.g_lane[lane].u_engine.rec_wr_ptr_reg;
      wire [COUNT_W-1:0] listed     = u_checker.list_count[lane];
      wire [CELL_W-1:0]  list_rd    = u_checker.list_rd[lane];
      wire [CELL_W-1:0]  list_wr    = u_checker.list_wr[lane];
      wire [LEN_W-1:0]   granted    = u_checker.list_granted[lane];
      wire [COUNT_W:0]   owed       = u_checker.owed[lane];
      wire               shown      = out_valid[lane] && out_admit[lane*2+:2] != 2'b00;
      wire [LEN_W-1:0]   shown_length = {u_checker.enq_d5[lane*(LEN_W+1)+1+:LEN_W]};
      wire               started_packet = !first_due || granting;

      reg [LEN_W-1:0]    packet_length [0:DEPTH];
      reg [LEN_W-1:0]    head_length;
      reg [COUNT_W+2:0]  owed_sum;
      reg                records_ok;
      reg                lengths_ok;
      integer            k;

      always @(*) begin
        for (k = 0; k <= DEPTH; k = k + 1) begin
          if (k < listed) packet_length[k] = u_checker.list_length[lane*DEPTH+((list_rd+k)%DEPTH)];
          else packet_length[k] = shown_length;
        end
        head_length = packet_length[0];
        owed_sum = 0;
        for (k = 0; k < DEPTH; k = k + 1)
          if (k < listed) owed_sum = owed_sum + packet_length[k];
        lengths_ok = 1'b1;
        for (k = 0; k < DEPTH; k = k + 1)
          if (k < listed && packet_length[k] == 0) lengths_ok = 1'b0;
        records_ok = 1'b1;
        for (k = 0; k < 16; k = k + 1)
          if (k < records) begin
            if (k + started_packet > DEPTH) records_ok = 1'b0;
            else if (dut.u_free_cells.g_lane[lane].u_engine.head_mem[(record_rd+k)%16][1+:LEN_W] !=
                     packet_length[k+started_packet] ||
                     dut.u_free_cells.g_lane[lane].u_engine.head_mem[(record_rd+k)%16][0] !=
                     (packet_length[k+started_packet] == 1))
              records_ok = 1'b0;
          end
      end

      wire [3:0] granted_wide = {2'b00, granted};
      wire [3:0] head_wide    = {2'b00, head_length};

      wire owed_ok =
          listed <= DEPTH && list_wr == list_rd + listed[CELL_W-1:0] &&
          owed == owed_sum - granted &&
          listed + shown == started_packet + records &&
          (started_packet || granted == 0) &&
          lengths_ok && (!shown || shown_length != 0) &&
          (!started_packet ||
           ((first_due ? (granting && grant_last && granted_wide + 1 == head_wide) :
                         (granted_wide + granting != 0 && granted_wide + granting + remaining == head_wide)) &&
            (!granting || (grant_first == (granted == 0) && grant_last == (granted_wide + 1 == head_wide))))) &&
          records_ok;

      wire engine_ok = record_wr == record_rd + records[3:0] && records <= 16 &&
                       (first_due || (remaining != 0 && last_due == (remaining == 1))) &&
                       (!granting || first_due == grant_last);

      a_owed_packets :
      assert property (@(posedge clk) !run || !u_checker.live || owed_ok);

      a_engine_state :
      assert property (@(posedge clk) !run || engine_ok);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Reference counts
  // ---------------------------------------------------------------------------
  // The count RAM holds the copies of a stored cell that have left, less the
  // departures still in the update stage. Each update reads the count the RAM
  // holds now, from the RAM or from the forward of the previous write.
  reg [L-1:0] deq_seen_d1 = 2'b00;
  reg [L-1:0] deq_seen_d2 = 2'b00;

  always @(posedge clk) begin
    deq_seen_d1 <= u_checker.live ? m_deq_valid : 2'b00;
    deq_seen_d2 <= deq_seen_d1;
  end

  wire [L-1:0] s1_valid  = dut.u_multicast.u_refcount.s1_valid_reg;
  wire [L-1:0] s1_multi  = dut.u_multicast.u_refcount.s1_multi_reg;
  wire [L-1:0] s1_owner  = dut.u_multicast.u_refcount.s1_owner_reg;
  wire [L-1:0] s1_fwd    = dut.u_multicast.u_refcount.s1_forward_reg;
  wire [L-1:0] rel_valid = dut.u_multicast.u_refcount.rel_valid_reg;
  wire         rc_done   = dut.u_multicast.u_refcount.init_done_reg;
  wire         rc_busy   = dut.u_multicast.u_refcount.init_busy_reg;
  wire         rc_addr   = dut.u_multicast.u_refcount.init_addr_reg;

  wire [COPY_BITS-1:0] bank_zero_0 = dut.u_multicast.u_refcount.g_bank[0].u_count_ram.g_flops.mem[0];
  wire [COPY_BITS-1:0] bank_zero_1 = dut.u_multicast.u_refcount.g_bank[1].u_count_ram.g_flops.mem[0];
  wire [COPY_BITS-1:0] bank_zero_2 = dut.u_multicast.u_refcount.g_bank[2].u_count_ram.g_flops.mem[0];
  wire [COPY_BITS-1:0] bank_zero_3 = dut.u_multicast.u_refcount.g_bank[3].u_count_ram.g_flops.mem[0];
  wire [COPY_BITS-1:0] bank_one_0  = dut.u_multicast.u_refcount.g_bank[0].u_count_ram.g_flops.mem[1];
  wire [COPY_BITS-1:0] bank_one_1  = dut.u_multicast.u_refcount.g_bank[1].u_count_ram.g_flops.mem[1];
  wire [COPY_BITS-1:0] bank_one_2  = dut.u_multicast.u_refcount.g_bank[2].u_count_ram.g_flops.mem[1];
  wire [COPY_BITS-1:0] bank_one_3  = dut.u_multicast.u_refcount.g_bank[3].u_count_ram.g_flops.mem[1];
  wire [CELL_W-1:0]   s1_cell_0   = dut.u_multicast.u_refcount.s1_cell_reg[0];
  wire [CELL_W-1:0]   s1_cell_1   = dut.u_multicast.u_refcount.s1_cell_reg[1];
  wire [COPY_BITS-1:0] s1_dep_0    = dut.u_multicast.u_refcount.s1_departures_reg[0];
  wire [COPY_BITS-1:0] s1_dep_1    = dut.u_multicast.u_refcount.s1_departures_reg[1];

  wire count_init_ok =
      rc_done == !rc_busy && (dut.init_done ? rc_done : (s1_valid == 0 && rel_valid == 0)) &&
      (!rc_busy || !rc_addr ||
       (bank_zero_0 == 0 && bank_zero_1 == 0 && bank_zero_2 == 0 && bank_zero_3 == 0));
  wire count_stages_ok =
      s1_valid == deq_seen_d1 && rel_valid == deq_seen_d2 &&
      (!rel_valid[0] || rel_cell_0 == u_checker.release_cell_d2[0+:CELL_W]) &&
      (!rel_valid[1] || rel_cell_1 == u_checker.release_cell_d2[CELL_W+:CELL_W]) &&
      (u_checker.release_d1 & ~s1_valid) == 2'b00 &&
      (!(&s1_owner) || s1_cell_0[1:0] != s1_cell_1[1:0]);

  a_count_init :
  assert property (@(posedge clk) !run || count_init_ok);

  a_count_stages :
  assert property (@(posedge clk) !run || count_stages_ok);

  generate
    for (lane = 0; lane < L; lane = lane + 1) begin : g_count_lane
      wire [CELL_W-1:0]   update_cell = (lane == 0) ? s1_cell_0 : s1_cell_1;
      wire [1:0]          cell_bank   = update_cell[1:0];
      wire                cell_addr   = update_cell[2];
      wire [COPY_BITS-1:0] copies      = u_checker.cell_copies[update_cell];
      wire                cell_held   = u_checker.held[update_cell];
      wire [COPY_BITS-1:0] cell_left   = u_checker.cell_left[update_cell];
      wire [COPY_BITS-1:0] departures  = (lane == 0) ? s1_dep_0 : s1_dep_1;
      wire [COPY_BITS-1:0] target      = dut.u_multicast.u_refcount.s1_target_reg[lane];
      wire [COPY_BITS-1:0] old_count   = dut.u_multicast.u_refcount.old_count[lane];
      wire                paired      = (lane == 1) && s1_valid[0] && s1_cell_0 == update_cell &&
                                        copies >= 2;
      wire                shared      = (lane == 0) && s1_valid[1] && s1_cell_1 == update_cell &&
                                        copies >= 2;
      wire                draining    =
          (u_checker.release_d2[0] && u_checker.release_cell_d2[0+:CELL_W] == update_cell) ||
          (u_checker.release_d2[1] && u_checker.release_cell_d2[CELL_W+:CELL_W] == update_cell);
      wire [COPY_BITS-1:0] stored_count =
          (cell_bank == 2'd0) ? ((cell_addr) ? bank_one_0 : bank_zero_0) :
          (cell_bank == 2'd1) ? ((cell_addr) ? bank_one_1 : bank_zero_1) :
          (cell_bank == 2'd2) ? ((cell_addr) ? bank_one_2 : bank_zero_2) :
                                ((cell_addr) ? bank_one_3 : bank_zero_3);
      wire update_ok =
          cell_held && !draining && s1_multi[lane] == (copies >= 2) &&
          s1_owner[lane] == (s1_multi[lane] && !paired) &&
          departures == (shared ? 2'd2 : 2'd1) &&
          target == copies - departures &&
          (!s1_owner[lane] || old_count == stored_count) &&
          (s1_multi[lane] ? (s1_owner[lane] ? u_checker.release_d1[lane] == (cell_left == 0) :
                                              !u_checker.release_d1[lane]) :
                            u_checker.release_d1[lane]);

      a_count_update :
      assert property (@(posedge clk) !run || !s1_valid[lane] || update_ok);
    end
  endgenerate

  generate
    for (pointer = 0; pointer < NUM_CELLS; pointer = pointer + 1) begin : g_count
      localparam BANK = pointer % BANKS;
      localparam ADDR = pointer / BANKS;

      wire [COPY_BITS-1:0] stored_count =
          dut.u_multicast.u_refcount.g_bank[BANK].u_count_ram.g_flops.mem[ADDR];
      wire [COPY_BITS-1:0] copies = u_checker.cell_copies[pointer];
      wire                draining =
          (u_checker.release_d2[0] && u_checker.release_cell_d2[0+:CELL_W] == pointer) ||
          (u_checker.release_d2[1] && u_checker.release_cell_d2[CELL_W+:CELL_W] == pointer);
      wire [COPY_BITS-1:0] in_update =
          ((s1_owner[0] && s1_cell_0 == pointer) ? s1_dep_0 : 2'd0) +
          ((s1_owner[1] && s1_cell_1 == pointer) ? s1_dep_1 : 2'd0);
      wire                pointer_held = u_checker.held[pointer];
      wire [COPY_BITS-1:0] pointer_left = u_checker.cell_left[pointer];
      wire [COPY_BITS-1:0] expected =
          (pointer_held && copies >= 2 && !draining) ? copies - pointer_left : 2'd0;
      wire count_ok = !rc_done || stored_count + in_update == expected;

      a_count_value :
      assert property (@(posedge clk) !run || count_ok);
    end
  endgenerate
`endif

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
