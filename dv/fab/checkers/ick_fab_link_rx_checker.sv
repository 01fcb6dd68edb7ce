// =============================================================================
// ick_fab_link_rx_checker.sv : bound assertions for link receive
// =============================================================================
`include "ick_fab_defs.vh"

module ick_fab_link_rx_checker #(
    `include "ick_fab_params.vh"
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              node_active,
    input logic [             NUM_LINKS-1:0] s_link_valid,
    input logic [             NUM_LINKS-1:0] s_link_ready,
    input logic [      NUM_LINKS*LINK_W-1:0] s_link_word,
    input logic [             NUM_LINKS-1:0] s_link_error,
    input logic [             NUM_LINKS-1:0] store,
    input logic [             NUM_LINKS-1:0] pop,
    input logic [             NUM_LINKS-1:0] head_valid,
    input logic [        `ICK_FAB_LANES-1:0] arrival_valid,
    input logic                              arrival_ready,
    input logic [ `ICK_FAB_LANES*NODE_W-1:0] arrival_src,
    input logic [`ICK_FAB_LANES*COUNT_W-1:0] arrival_seq,
    input logic [        `ICK_FAB_LANES-1:0] arrival_eop,
    input logic [ `ICK_FAB_LANES*DATA_W-1:0] arrival_data,
    input logic [        `ICK_FAB_LANES-1:0] credit_in_valid,
    input logic                              status_in_valid,
    input logic [             NUM_LINKS-1:0] link_received,
    input logic [             NUM_LINKS-1:0] link_check_error,
    input logic [             NUM_LINKS-1:0] link_header_error
);

  localparam FIFO_DEPTH = 4;

  // ===========================================================================
  // Link handshakes
  // ===========================================================================
  // Fields are read from the ports inline, because a wire declared in the
  // loop is not sampled at the clock edge by every simulator
  genvar link;
  generate
    for (link = 0; link < NUM_LINKS; link = link + 1) begin : g_link
      integer count_reg;

      assert property (@(posedge clk) disable iff (!rst_n)
          s_link_valid[link] && !s_link_ready[link] |=>
          s_link_valid[link] && $stable(
          {s_link_word[link*LINK_W+:LINK_W], s_link_error[link]}
      ))
      else $error("link %0d word withdrawn or changed before ready", link);

      // FIFO occupancy kept here from its pushes and pops
      always_ff @(posedge clk) begin
        if (!rst_n || !node_active) count_reg <= 0;
        else count_reg <= count_reg + store[link] - pop[link];
      end

      assert property (@(posedge clk) disable iff (!rst_n) count_reg <= FIFO_DEPTH)
      else $error("link %0d FIFO holds %0d words", link, count_reg);

      assert property (@(posedge clk) disable iff (!rst_n) head_valid[link] == (count_reg != 0))
      else $error("link %0d head valid differs from the occupancy", link);

      // Ready comes up one cycle after reset
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) |-> s_link_ready[link] == (count_reg < FIFO_DEPTH))
      else $error("link %0d ready differs from its free space", link);

      assert property (@(posedge clk) disable iff (!rst_n)
          store[link] |-> s_link_valid[link] && s_link_ready[link] && node_active &&
          !s_link_error[link])
      else $error("link %0d stored a word that was not taken or had a check error", link);

      assert property (@(posedge clk) disable iff (!rst_n)
          s_link_valid[link] && s_link_ready[link] |=> link_received[link])
      else $error("link %0d word taken but not counted", link);

      assert property (@(posedge clk) disable iff (!rst_n)
          !(s_link_valid[link] && s_link_ready[link]) |=> !link_received[link])
      else $error("link %0d counted a word that was not taken", link);

      assert property (@(posedge clk) disable iff (!rst_n)
          (link_check_error[link] || link_header_error[link]) |-> link_received[link] &&
          !(link_check_error[link] && link_header_error[link]))
      else $error("link %0d drop counts inconsistent", link);
    end
  endgenerate

  // ===========================================================================
  // Picks
  // ===========================================================================
  assert property (@(posedge clk) disable iff (!rst_n) (pop & ~head_valid) == '0)
  else $error("pop from empty link FIFOs %b", pop & ~head_valid);

  assert property (@(posedge clk) disable iff (!rst_n) !node_active |-> (pop == '0))
  else $error("word passed on while the node is not active");

  assert property (@(posedge clk) disable iff (!rst_n) $countones(pop) <= 2 * `ICK_FAB_LANES)
  else $error("more than four words picked in one cycle");

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assert property (@(posedge clk) disable iff (!rst_n)
      (arrival_valid != '0) && !arrival_ready |=> $stable(
      {arrival_valid, arrival_src, arrival_seq, arrival_eop, arrival_data}
  ))
  else $error("arrival withdrawn or changed before arrival_ready");

  assert property (@(posedge clk) disable iff (!rst_n) arrival_valid[1] |-> arrival_valid[0])
  else $error("arrival lane 1 used while lane 0 is idle");

  assert property (@(posedge clk) disable iff (!rst_n) credit_in_valid[1] |-> credit_in_valid[0])
  else $error("credit lane 1 used while lane 0 is idle");

  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      credit_in_valid
  ) + status_in_valid <= 2)
  else $error("more than two control messages in one cycle");

  // ===========================================================================
  // Reset
  // ===========================================================================
  assert property (@(posedge clk) !rst_n |=> (arrival_valid == '0) && (credit_in_valid == '0) &&
      !status_in_valid && (s_link_ready == '0) && (link_received == '0))
  else $error("link receive active after a reset cycle");

endmodule

bind ick_fab_link_rx ick_fab_link_rx_checker #(
    .NUM_NODES(NUM_NODES),
    .NUM_LINKS(NUM_LINKS),
    .WINDOW   (WINDOW),
    .DATA_W   (DATA_W)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .node_active      (node_active),
    .s_link_valid     (s_link_valid),
    .s_link_ready     (s_link_ready),
    .s_link_word      (s_link_word),
    .s_link_error     (s_link_error),
    .store            (store),
    .pop              (pop),
    .head_valid       (head_valid),
    .arrival_valid    (arrival_valid),
    .arrival_ready    (arrival_ready),
    .arrival_src      (arrival_src),
    .arrival_seq      (arrival_seq),
    .arrival_eop      (arrival_eop),
    .arrival_data     (arrival_data),
    .credit_in_valid  (credit_in_valid),
    .status_in_valid  (status_in_valid),
    .link_received    (link_received),
    .link_check_error (link_check_error),
    .link_header_error(link_header_error)
);
