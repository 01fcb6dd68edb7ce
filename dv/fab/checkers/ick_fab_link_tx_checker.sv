// =============================================================================
// ick_fab_link_tx_checker.sv : bound assertions for link transmit
// =============================================================================
`include "ick_fab_defs.vh"

module ick_fab_link_tx_checker #(
    `include "ick_fab_params.vh"
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [            NODE_W-1:0] cfg_node_id,
    input logic                          node_active,
    input logic [         NUM_LINKS-1:0] usable,
    input logic [    `ICK_FAB_LANES-1:0] cell_valid,
    input logic [`ICK_FAB_TX_ROOM_W-1:0] cell_room,
    input logic [`ICK_FAB_TX_ROOM_W-1:0] count_reg,
    input logic [                   1:0] data_pops,
    input logic                          credit_msg_valid,
    input logic                          credit_msg_ready,
    input logic [            NODE_W-1:0] credit_msg_dest,
    input logic [           COUNT_W-1:0] credit_msg_limit,
    input logic [           COUNT_W-1:0] credit_msg_base,
    input logic                          credit_msg_ack,
    input logic                          credit_msg_resync,
    input logic                          status_msg_valid,
    input logic                          status_msg_ready,
    input logic [            NODE_W-1:0] status_msg_dest,
    input logic [           COUNT_W-1:0] status_msg_number,
    input logic [           COUNT_W-1:0] status_msg_sent,
    input logic [         BACKLOG_W-1:0] status_msg_backlog,
    input logic                          status_msg_init,
    input logic [                   1:0] hold_valid,
    input logic [                   1:0] hold_pop,
    input logic [                   1:0] credit_count,
    input logic [                   1:0] status_count,
    input logic [         NUM_LINKS-1:0] free,
    input logic [         NUM_LINKS-1:0] place,
    input logic [         NUM_LINKS-1:0] m_link_valid,
    input logic [         NUM_LINKS-1:0] m_link_ready,
    input logic [  NUM_LINKS*LINK_W-1:0] m_link_word,
    input logic [         NUM_LINKS-1:0] link_sent,
    input logic [         NUM_LINKS-1:0] link_discarded
);

  localparam QUEUE_DEPTH = 8;
  localparam TYPE_W = `ICK_FAB_TYPE_W;

  // ===========================================================================
  // Inputs from the neighbours
  // ===========================================================================
  assert property (@(posedge clk) disable iff (!rst_n) $countones(cell_valid) <= cell_room)
  else $error("%0d cells presented with room for %0d", $countones(cell_valid), cell_room);

  // A message is withdrawn without ready only when the node stops being active
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_msg_valid && !credit_msg_ready && node_active |=> credit_msg_valid && $stable(
      {credit_msg_dest, credit_msg_limit, credit_msg_base, credit_msg_ack, credit_msg_resync}
  ))
  else $error("CREDIT message withdrawn or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      status_msg_valid && !status_msg_ready && node_active |=> status_msg_valid && $stable(
      {status_msg_dest, status_msg_number, status_msg_sent, status_msg_backlog, status_msg_init}
  ))
  else $error("STATUS message withdrawn or changed before ready");

  // ===========================================================================
  // Data cell queue and holding registers
  // ===========================================================================
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= QUEUE_DEPTH)
  else $error("data cell queue holds %0d cells", count_reg);

  assert property (@(posedge clk) disable iff (!rst_n) cell_room == QUEUE_DEPTH - count_reg)
  else $error("cell_room differs from the free entries");

  assert property (@(posedge clk) disable iff (!rst_n) {2'b00, data_pops} <= count_reg)
  else $error("more cells placed than the queue holds");

  assert property (@(posedge clk) disable iff (!rst_n) (credit_count <= 2) && (status_count <= 2))
  else $error("holding register count above two");

  assert property (@(posedge clk) disable iff (!rst_n)
      credit_msg_ready |-> (credit_count < 2) || hold_pop[0])
  else $error("CREDIT ready with both holding entries in use");

  assert property (@(posedge clk) disable iff (!rst_n)
      status_msg_ready |-> (status_count < 2) || hold_pop[1])
  else $error("STATUS ready with both holding entries in use");

  assert property (@(posedge clk) disable iff (!rst_n) (hold_pop & ~hold_valid) == '0)
  else $error("control message placed from an empty holding register");

  // ===========================================================================
  // Placement
  // ===========================================================================
  assert property (@(posedge clk) disable iff (!rst_n) (place & ~free) == '0)
  else $error("word placed on links %b that are not free", place & ~free);

  assert property (@(posedge clk) disable iff (!rst_n) (free & ~usable) == '0)
  else $error("link counted free while down or disabled");

  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      place
  ) == $countones(
      hold_pop
  ) + data_pops)
  else $error("placed words differ from the items taken");

  // ===========================================================================
  // Link outputs
  // ===========================================================================
  // Fields are read from the ports inline, because a wire declared in the
  // loop is not sampled at the clock edge by every simulator
  genvar link;
  generate
    for (link = 0; link < NUM_LINKS; link = link + 1) begin : g_link
      assert property (@(posedge clk) disable iff (!rst_n)
          m_link_valid[link] && !m_link_ready[link] && usable[link] && node_active |=>
          m_link_valid[link] && $stable(
          m_link_word[link*LINK_W+:LINK_W]
      ))
      else $error("link %0d word withdrawn or changed before ready", link);

      assert property (@(posedge clk) disable iff (!rst_n)
          m_link_valid[link] |-> (m_link_word[link*LINK_W+`ICK_FAB_HDR_TYPE+:TYPE_W] != `ICK_FAB_TYPE_NONE))
      else $error("link %0d carries a word of type none", link);

      assert property (@(posedge clk) disable iff (!rst_n) m_link_valid[link] && $changed(
          m_link_word[link*LINK_W+:LINK_W]
      ) |-> (m_link_word[link*LINK_W+TYPE_W+:NODE_W] == cfg_node_id))
      else $error("link %0d word source differs from the node number", link);

      assert property (@(posedge clk) disable iff (!rst_n)
          m_link_valid[link] && m_link_ready[link] |=> link_sent[link])
      else $error("link %0d handshake not counted", link);

      assert property (@(posedge clk) disable iff (!rst_n)
          !(m_link_valid[link] && m_link_ready[link]) |=> !link_sent[link])
      else $error("link %0d counted a word without a handshake", link);

      assert property (@(posedge clk) disable iff (!rst_n)
          link_discarded[link] |-> !link_sent[link] && $past(
          !usable[link] && node_active
      ))
      else $error("link %0d discarded a word while usable", link);

      assert property (@(posedge clk) disable iff (!rst_n)
          m_link_valid[link] && !m_link_ready[link] && !usable[link] && node_active |=>
          link_discarded[link] && !m_link_valid[link])
      else $error("link %0d dropped a word without counting it", link);
    end
  endgenerate

  // ===========================================================================
  // Node not active
  // ===========================================================================
  // Every word held is dropped in the first cycle in which the node is not
  // active, and nothing is placed while it stays so.
  assert property (@(posedge clk) disable iff (!rst_n)
      !node_active |-> (place == '0) && (hold_pop == '0) && (data_pops == '0))
  else $error("word placed while the node is not active");

  assert property (@(posedge clk) disable iff (!rst_n)
      !node_active |=> (m_link_valid == '0) && (count_reg == '0) && (credit_count == '0) &&
      (status_count == '0) && (link_discarded == '0))
  else $error("word held or counted after the node stopped being active");

  // ===========================================================================
  // Reset
  // ===========================================================================
  assert property (@(posedge clk) !rst_n |=> (m_link_valid == '0) && (count_reg == '0) &&
      !credit_msg_ready && !status_msg_ready && (link_sent == '0) && (link_discarded == '0))
  else $error("link transmit active after a reset cycle");

endmodule

bind ick_fab_link_tx ick_fab_link_tx_checker #(
    .NUM_NODES(NUM_NODES),
    .NUM_LINKS(NUM_LINKS),
    .WINDOW   (WINDOW),
    .DATA_W   (DATA_W)
) u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_node_id       (cfg_node_id),
    .node_active       (node_active),
    .usable            (usable),
    .cell_valid        (cell_valid),
    .cell_room         (cell_room),
    .count_reg         (count_reg),
    .data_pops         (data_pops),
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
    .hold_valid        (hold_valid),
    .hold_pop          (hold_pop),
    .credit_count      (g_hold[0].fill_reg),
    .status_count      (g_hold[1].fill_reg),
    .free              (free),
    .place             (place),
    .m_link_valid      (m_link_valid),
    .m_link_ready      (m_link_ready),
    .m_link_word       (m_link_word),
    .link_sent         (link_sent),
    .link_discarded    (link_discarded)
);
