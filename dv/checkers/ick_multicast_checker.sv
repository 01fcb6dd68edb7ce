// =============================================================================
// ick_multicast_checker.sv : multicast unit assertions
// =============================================================================
`include "ick_defs.vh"

module ick_multicast_checker #(
    `include "ick_params.vh"
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    input wire [          `ICK_LANES-1:0] cmp_valid,
    input wire [          `ICK_LANES-1:0] cmp_ready,
    input wire [   `ICK_LANES*CELL_W-1:0] cmp_first_cell,
    input wire [`ICK_LANES*NUM_PORTS-1:0] cmp_dest,
    input wire [   `ICK_LANES*COPY_W-1:0] cmp_copies,

    input wire [`ICK_LANES-1:0] app_valid,
    input wire [`ICK_LANES-1:0] app_ready,
    input wire [   QUEUE_W-1:0] app_queue0,
    input wire [     SEQ_W-1:0] app_seq0,
    input wire [    CELL_W-1:0] app_first_cell0,

    input wire [       `ICK_LANES-1:0] deq_valid,
    input wire [`ICK_LANES*CELL_W-1:0] deq_cell,
    input wire [`ICK_LANES*COPY_W-1:0] deq_copies,

    input wire [       `ICK_LANES-1:0] rel_valid,
    input wire [`ICK_LANES*CELL_W-1:0] rel_cell,
    input wire [       `ICK_LANES-1:0] rel_last
);

  localparam L = `ICK_LANES;
  localparam [COPY_W-1:0] TWO_COPIES = 2;

  // ---------------------------------------------------------------------------
  // Lane views
  // ---------------------------------------------------------------------------
  wire [NUM_PORTS-1:0] cmp_dest0 = cmp_dest[0+:NUM_PORTS];
  wire [NUM_PORTS-1:0] cmp_dest1 = cmp_dest[NUM_PORTS+:NUM_PORTS];
  wire [   COPY_W-1:0] cmp_copies0 = cmp_copies[0+:COPY_W];
  wire [   COPY_W-1:0] cmp_copies1 = cmp_copies[COPY_W+:COPY_W];
  wire [   CELL_W-1:0] deq_cell0 = deq_cell[0+:CELL_W];
  wire [   CELL_W-1:0] deq_cell1 = deq_cell[CELL_W+:CELL_W];
  wire [   COPY_W-1:0] deq_copies0 = deq_copies[0+:COPY_W];
  wire [   COPY_W-1:0] deq_copies1 = deq_copies[COPY_W+:COPY_W];
  wire [   CELL_W-1:0] rel_cell0 = rel_cell[0+:CELL_W];
  wire [   CELL_W-1:0] rel_cell1 = rel_cell[CELL_W+:CELL_W];
  wire                 deq_multi0 = deq_valid[0] && (deq_copies0 > 1);
  wire                 deq_multi1 = deq_valid[1] && (deq_copies1 > 1);
  wire                 deq_same = deq_valid[0] && deq_valid[1] && (deq_cell0 == deq_cell1);

  // ---------------------------------------------------------------------------
  // Completion records
  // ---------------------------------------------------------------------------
  a_cmp_hold0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid[0] && !cmp_ready[0] |=> cmp_valid[0] && $stable(
      cmp_dest0
  ) && $stable(
      cmp_first_cell[0*CELL_W+:CELL_W]
  ))
  else $error("completion record on lane 0 changed while waiting");

  a_cmp_copies0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid[0] |-> (cmp_dest0 != '0) && ($countones(
      cmp_dest0
  ) == cmp_copies0))
  else $error("completion record on lane 0 has copies %0d for dest %b", cmp_copies0, cmp_dest0);

  a_cmp_hold1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid[1] && !cmp_ready[1] |=> cmp_valid[1] && $stable(
      cmp_dest1
  ) && $stable(
      cmp_first_cell[1*CELL_W+:CELL_W]
  ))
  else $error("completion record on lane 1 changed while waiting");

  a_cmp_copies1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid[1] |-> (cmp_dest1 != '0) && ($countones(
      cmp_dest1
  ) == cmp_copies1))
  else $error("completion record on lane 1 has copies %0d for dest %b", cmp_copies1, cmp_dest1);

  // ---------------------------------------------------------------------------
  // Append ports
  // ---------------------------------------------------------------------------
  a_app_packed :
  assert property (@(posedge clk) disable iff (!rst_n) app_valid[1] |-> app_valid[0])
  else $error("append port 1 valid without port 0");

  a_app_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n) app_ready[1] |-> app_ready[0])
  else $error("append ready on port 1 without port 0");

  a_app_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      app_valid[0] && !app_ready[0] |=> app_valid[0] && $stable(
      app_queue0
  ) && $stable(
      app_seq0
  ) && $stable(
      app_first_cell0
  ))
  else $error("append port 0 changed while waiting");

  a_app_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> app_valid == '0)
  else $error("append valid after reset");

  // ---------------------------------------------------------------------------
  // Dequeue rules
  // ---------------------------------------------------------------------------
  a_deq_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_multi0 && deq_multi1 && (deq_cell0 != deq_cell1) |->
      deq_cell0[BANK_W-1:0] != deq_cell1[BANK_W-1:0])
  else $error("multicast cells %0d, %0d share a bank", $sampled(deq_cell0), $sampled(deq_cell1));

  a_deq_pair_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_same |-> (deq_copies0 == deq_copies1) && (deq_copies0 > 1))
  else $error("cell %0d dequeued twice with unequal copies", $sampled(deq_cell0));

  a_deq_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid != '0 |-> init_done)
  else $error("dequeue before initialization ended");

  a_init_level :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done)
  else $error("init_done fell without a reset");

  // ---------------------------------------------------------------------------
  // Release timing
  // ---------------------------------------------------------------------------
  reg [CELL_W-1:0] deq_cell0_d1;
  reg [CELL_W-1:0] deq_cell0_d2;
  reg [CELL_W-1:0] deq_cell1_d1;
  reg [CELL_W-1:0] deq_cell1_d2;

  always @(posedge clk) begin
    deq_cell0_d1 <= deq_cell0;
    deq_cell0_d2 <= deq_cell0_d1;
    deq_cell1_d1 <= deq_cell1;
    deq_cell1_d2 <= deq_cell1_d1;
  end

  a_rel_follows0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid[0] |-> ##2 rel_valid[0] && (rel_cell0 == deq_cell0_d2))
  else $error("dequeue on lane 0 not released two cycles later");

  a_rel_caused0 :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid[0] |-> $past(deq_valid[0], 2))
  else $error("release on lane 0 without a dequeue");

  a_rel_follows1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid[1] |-> ##2 rel_valid[1] && (rel_cell1 == deq_cell1_d2))
  else $error("dequeue on lane 1 not released two cycles later");

  a_rel_caused1 :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid[1] |-> $past(deq_valid[1], 2))
  else $error("release on lane 1 without a dequeue");

  a_rel_once_per_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid[0] && rel_valid[1] && (rel_cell0 == rel_cell1) |-> !(rel_last[0] && rel_last[1]))
  else $error("cell %0d released on both lanes", $sampled(rel_cell0));

  // ---------------------------------------------------------------------------
  // Shadow departure counts, released exactly on the last copy
  // ---------------------------------------------------------------------------
  reg     [COPY_W-1:0] shadow_count   [0:NUM_CELLS-1];
  reg     [     L-1:0] expect_last_d1;
  reg     [     L-1:0] expect_last_d2;
  reg                  pair_d1;
  reg                  pair_d2;

  integer              c;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < NUM_CELLS; c = c + 1) shadow_count[c] <= '0;
      expect_last_d1 <= '0;
      expect_last_d2 <= '0;
      pair_d1        <= 1'b0;
      pair_d2        <= 1'b0;
    end else begin
      expect_last_d2 <= expect_last_d1;
      expect_last_d1 <= '0;
      pair_d2        <= pair_d1;
      pair_d1        <= deq_same && deq_multi0;
      if (deq_same && deq_multi0) begin
        if (shadow_count[deq_cell0] + 2 >= deq_copies0) begin
          shadow_count[deq_cell0] <= '0;
          expect_last_d1          <= 2'b01;
        end else begin
          shadow_count[deq_cell0] <= shadow_count[deq_cell0] + TWO_COPIES;
        end
      end else begin
        if (deq_valid[0]) begin
          if (shadow_count[deq_cell0] + 1 >= deq_copies0) begin
            shadow_count[deq_cell0] <= '0;
            expect_last_d1[0]       <= 1'b1;
          end else begin
            shadow_count[deq_cell0] <= shadow_count[deq_cell0] + 1'b1;
          end
        end
        if (deq_valid[1]) begin
          if (shadow_count[deq_cell1] + 1 >= deq_copies1) begin
            shadow_count[deq_cell1] <= '0;
            expect_last_d1[1]       <= 1'b1;
          end else begin
            shadow_count[deq_cell1] <= shadow_count[deq_cell1] + 1'b1;
          end
        end
      end
    end
  end

  a_rel_last_total :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      rel_valid & rel_last
  ) == $countones(
      expect_last_d2
  ))
  else $error("released %b, last copies expected %b", rel_valid & rel_last, expect_last_d2);

  a_rel_last_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pair_d2 |-> ((rel_valid & rel_last) == expect_last_d2))
  else $error("released %b, last copies expected %b", rel_valid & rel_last, expect_last_d2);

endmodule

bind ick_multicast ick_multicast_checker #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_CLASSES  (NUM_CLASSES),
    .NUM_CELLS    (NUM_CELLS),
    .MAX_PKT_CELLS(MAX_PKT_CELLS),
    .DESC_PER_POOL(DESC_PER_POOL)
) u_multicast_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_done      (init_done),
    .cmp_valid      (cmp_valid),
    .cmp_ready      (cmp_ready),
    .cmp_first_cell (cmp_first_cell),
    .cmp_dest       (cmp_dest),
    .cmp_copies     (cmp_copies),
    .app_valid      (app_valid),
    .app_ready      (app_ready),
    .app_queue0     (app_queue[QUEUE_W-1:0]),
    .app_seq0       (app_seq[SEQ_W-1:0]),
    .app_first_cell0(app_first_cell[CELL_W-1:0]),
    .deq_valid      (deq_valid),
    .deq_cell       (deq_cell),
    .deq_copies     (deq_copies),
    .rel_valid      (rel_valid),
    .rel_cell       (rel_cell),
    .rel_last       (rel_last)
);
