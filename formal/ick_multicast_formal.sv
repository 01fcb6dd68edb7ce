// =============================================================================
// ick_multicast_formal.sv : release stream proof harness
// =============================================================================
`include "ick_defs.vh"

module ick_multicast_formal (
    input wire                    clk,
    input wire                    rst_n,
    input wire [  `ICK_LANES-1:0] deq_valid,
    input wire [`ICK_LANES*1-1:0] deq_port,
    input wire [`ICK_LANES*1-1:0] deq_class,
    input wire [`ICK_LANES*3-1:0] deq_cell,
    input wire [  `ICK_LANES-1:0] deq_eop,
    input wire [  `ICK_LANES-1:0] deq_charge,
    input wire [`ICK_LANES*2-1:0] deq_group,
    input wire                    store_valid,
    input wire [             2:0] store_cell,
    input wire [             1:0] store_copies
);

  // ---------------------------------------------------------------------------
  // Geometry under proof
  // ---------------------------------------------------------------------------
  localparam NUM_PORTS = 2;
  localparam NUM_CLASSES = 1;
  localparam NUM_CELLS = 8;
  localparam CELL_W = 3;
  localparam COPY_W = 2;
  localparam QUEUE_W = 2;
  localparam GROUP_W = 2;
  localparam L = `ICK_LANES;

  localparam [1:0] CELL_FREE = 2'd0;
  localparam [1:0] CELL_STORED = 2'd1;
  localparam [1:0] CELL_DRAINED = 2'd2;

  // ---------------------------------------------------------------------------
  // Unit under proof, append side idle
  // ---------------------------------------------------------------------------
  wire [ L*COPY_W-1:0] deq_copies;
  wire [        L-1:0] rel_valid;
  wire [L*QUEUE_W-1:0] rel_queue;
  wire [ L*CELL_W-1:0] rel_cell;
  wire [        L-1:0] rel_last;
  wire [        L-1:0] rel_eop;
  wire [        L-1:0] rel_charge;
  wire [L*GROUP_W-1:0] rel_group;
  wire                 init_done;
  wire [        L-1:0] cmp_ready;
  wire [        L-1:0] app_valid;
  wire [L*QUEUE_W-1:0] app_queue;
  wire [        L-1:0] app_lane;
  wire [ L*CELL_W-1:0] app_first_cell;
  wire [      L*6-1:0] app_length;
  wire [ L*COPY_W-1:0] app_copies;
  wire [        L-1:0] app_charge;
  wire [L*GROUP_W-1:0] app_group;
  wire [     L*16-1:0] app_seq;

  ick_multicast #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(36),
      .DESC_PER_POOL(NUM_CELLS / 2)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .cmp_valid     ({L{1'b0}}),
      .cmp_ready     (cmp_ready),
      .cmp_first_cell({(L * CELL_W) {1'b0}}),
      .cmp_length    ({(L * 6) {1'b0}}),
      .cmp_dest      ({(L * NUM_PORTS) {1'b0}}),
      .cmp_class     ({L{1'b0}}),
      .cmp_seq       ({(L * NUM_PORTS * 16) {1'b0}}),
      .cmp_charge    ({L{1'b0}}),
      .cmp_group     ({(L * GROUP_W) {1'b0}}),
      .cmp_copies    ({(L * COPY_W) {1'b0}}),
      .app_valid     (app_valid),
      .app_ready     ({L{1'b0}}),
      .app_queue     (app_queue),
      .app_lane      (app_lane),
      .app_first_cell(app_first_cell),
      .app_length    (app_length),
      .app_copies    (app_copies),
      .app_charge    (app_charge),
      .app_group     (app_group),
      .app_seq       (app_seq),
      .deq_valid     (deq_valid),
      .deq_port      (deq_port),
      .deq_class     (deq_class),
      .deq_cell      (deq_cell),
      .deq_eop       (deq_eop),
      .deq_copies    (deq_copies),
      .deq_charge    (deq_charge),
      .deq_group     (deq_group),
      .rel_valid     (rel_valid),
      .rel_queue     (rel_queue),
      .rel_cell      (rel_cell),
      .rel_last      (rel_last),
      .rel_eop       (rel_eop),
      .rel_charge    (rel_charge),
      .rel_group     (rel_group)
  );

  // ---------------------------------------------------------------------------
  // Model of the stored cells
  // ---------------------------------------------------------------------------
  reg     [     NUM_CELLS*2-1:0] state = '0;
  reg     [NUM_CELLS*COPY_W-1:0] copies = '0;
  reg     [NUM_CELLS*COPY_W-1:0] departed = '0;
  reg                            started = 1'b0;
  reg     [               L-1:0] valid_d1 = '0;
  reg     [               L-1:0] valid_d2 = '0;
  reg     [               L-1:0] last_d1 = '0;
  reg     [               L-1:0] last_d2 = '0;
  reg                            pair_d1 = 1'b0;
  reg                            pair_d2 = 1'b0;
  reg     [        L*CELL_W-1:0] cell_d1 = '0;
  reg     [        L*CELL_W-1:0] cell_d2 = '0;

  integer                        i;

  wire    [          CELL_W-1:0] cell0 = deq_cell[0+:CELL_W];
  wire    [          CELL_W-1:0] cell1 = deq_cell[CELL_W+:CELL_W];
  wire                           paired = deq_valid[0] && deq_valid[1] && (cell0 == cell1);
  wire    [          COPY_W-1:0] count0 = departed[cell0*COPY_W+:COPY_W] + (paired ? 2'd2 : 2'd1);
  wire    [          COPY_W-1:0] count1 = departed[cell1*COPY_W+:COPY_W] + 2'd1;
  wire                           done0 = (count0 == copies[cell0*COPY_W+:COPY_W]);
  wire                           done1 = !paired && (count1 == copies[cell1*COPY_W+:COPY_W]);

  assign deq_copies = {copies[cell1*COPY_W+:COPY_W], copies[cell0*COPY_W+:COPY_W]};

  always @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      state <= '0;
      valid_d1 <= '0;
      valid_d2 <= '0;
      last_d1 <= '0;
      last_d2 <= '0;
      pair_d1 <= 1'b0;
      pair_d2 <= 1'b0;
    end else begin
      valid_d1 <= deq_valid;
      valid_d2 <= valid_d1;
      last_d1  <= {deq_valid[1] & done1, deq_valid[0] & done0};
      last_d2  <= last_d1;
      pair_d1  <= paired;
      pair_d2  <= pair_d1;
      cell_d1  <= deq_cell;
      cell_d2  <= cell_d1;

      // A drained cell is free once its release has been presented.
      if (valid_d2[0] && last_d2[0]) state[cell_d2[0+:CELL_W]*2+:2] <= CELL_FREE;
      if (valid_d2[1] && last_d2[1]) state[cell_d2[CELL_W+:CELL_W]*2+:2] <= CELL_FREE;

      if (store_valid) begin
        state[store_cell * 2 +:2]    <= CELL_STORED;
        copies[store_cell * COPY_W +:COPY_W]   <= store_copies;
        departed[store_cell * COPY_W +:COPY_W] <= '0;
      end

      if (deq_valid[0]) begin
        departed[cell0*COPY_W+:COPY_W] <= count0;
        if (done0) state[cell0*2+:2] <= CELL_DRAINED;
      end
      if (deq_valid[1] && !paired) begin
        departed[cell1*COPY_W+:COPY_W] <= count1;
        if (done1) state[cell1*2+:2] <= CELL_DRAINED;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Egress rules
  // ---------------------------------------------------------------------------
  wire multi0 = copies[cell0*COPY_W+:COPY_W] > 1;
  wire multi1 = copies[cell1*COPY_W+:COPY_W] > 1;

  always @(*) begin
    if (!started) assume (!rst_n);
    if (deq_valid != '0) assume (rst_n && init_done);
    if (deq_valid[0]) assume (state[cell0*2+:2] == CELL_STORED);
    if (deq_valid[1]) assume (state[cell1*2+:2] == CELL_STORED);
    if (paired) assume (multi0 && departed[cell0*COPY_W+:COPY_W] == '0);
    if (deq_valid[0] && deq_valid[1] && !paired && multi0 && multi1)
      assume (cell0[1:0] != cell1[1:0]);
    if (store_valid) begin
      assume (state[store_cell*2+:2] == CELL_FREE);
      assume (store_copies != '0 && store_copies <= NUM_PORTS);
      assume (!(deq_valid[0] && cell0 == store_cell));
      assume (!(deq_valid[1] && cell1 == store_cell));
    end
  end

  // ---------------------------------------------------------------------------
  // Release stream properties
  // ---------------------------------------------------------------------------
  wire [L-1:0] released = rel_valid & rel_last;
  wire [  1:0] released_count = {1'b0, released[0]} + {1'b0, released[1]};
  wire [  1:0] expected_count = {1'b0, last_d2[0]} + {1'b0, last_d2[1]};

  p_rel_timing :
  assert property (@(posedge clk) !started || rel_valid == valid_d2);

  p_rel_cell0 :
  assert property (@(posedge clk) !started || !valid_d2[0] ||
                   rel_cell[0+:CELL_W] == cell_d2[0+:CELL_W]);

  p_rel_cell1 :
  assert property (@(posedge clk) !started || !valid_d2[1] ||
                   rel_cell[CELL_W+:CELL_W] == cell_d2[CELL_W+:CELL_W]);

  p_rel_last_lane :
  assert property (@(posedge clk) !started || pair_d2 || released == last_d2);

  p_rel_once :
  assert property (@(posedge clk) !started || released_count == expected_count);

  p_rel_drained0 :
  assert property (@(posedge clk) !started || !released[0] ||
                   state[rel_cell[0+:CELL_W] * 2 +:2] == CELL_DRAINED);

  p_rel_drained1 :
  assert property (@(posedge clk) !started || !released[1] ||
                   state[rel_cell[CELL_W+:CELL_W] * 2 +:2] == CELL_DRAINED);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  reg [       L-1:0] multi_d1 = '0;
  reg [L*CELL_W-1:0] deq_cell_d1 = '0;
  reg                released_before = 1'b0;

  always @(posedge clk) begin
    multi_d1    <= {deq_valid[1] && multi1, deq_valid[0] && multi0};
    deq_cell_d1 <= deq_cell;
    if (started && rst_n && released[0] && rel_cell[0+:CELL_W] == 3'd5) released_before <= 1'b1;
  end

  c_pair_release :
  cover property (@(posedge clk) started && rst_n && pair_d2 && released != '0);

  c_back_to_back :
  cover property (@(posedge clk) started && rst_n && deq_valid[1] && multi1 && multi_d1[0] &&
                  cell1 == deq_cell_d1[0+:CELL_W] && done1);

  c_cross_bank :
  cover property (@(posedge clk) started && rst_n && released[0] && rel_valid[1] &&
                  !pair_d2 && deq_copies[0+:COPY_W] == 2'd2);

  c_reuse :
  cover property (@(posedge clk) started && rst_n && released_before && released[0] &&
                  rel_cell[0+:CELL_W] == 3'd5);

endmodule
