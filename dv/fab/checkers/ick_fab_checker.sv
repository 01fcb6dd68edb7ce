// =============================================================================
// ick_fab_checker.sv : port assertions of ick_fab
// =============================================================================
`include "ick_fab_defs.vh"

module ick_fab_checker #(
`include "ick_fab_params.vh"
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire                              pclk,
    input wire                              presetn,
    input wire [NODE_W-1:0]                 cfg_node_id,
    input wire [NUM_LINKS-1:0]              cfg_link_enable,
    input wire                              node_active,
    input wire [`ICK_FAB_LANES-1:0]         s_tx_valid,
    input wire [`ICK_FAB_LANES-1:0]         s_tx_ready,
    input wire [`ICK_FAB_LANES*NODE_W-1:0]  s_tx_dest,
    input wire [`ICK_FAB_LANES-1:0]         s_tx_eop,
    input wire [`ICK_FAB_LANES*DATA_W-1:0]  s_tx_data,
    input wire [NUM_NODES-1:0]              m_credit,
    input wire [NUM_NODES-1:0]              m_dest_up,
    input wire [NUM_LINKS-1:0]              m_link_valid,
    input wire [NUM_LINKS-1:0]              m_link_ready,
    input wire [NUM_LINKS*LINK_W-1:0]       m_link_word,
    input wire [NUM_LINKS-1:0]              link_up,
    input wire [NUM_LINKS-1:0]              s_link_valid,
    input wire [NUM_LINKS-1:0]              s_link_ready,
    input wire [NUM_LINKS*LINK_W-1:0]       s_link_word,
    input wire [NUM_LINKS-1:0]              s_link_error,
    input wire [`ICK_FAB_LANES-1:0]         m_rx_valid,
    input wire [`ICK_FAB_LANES-1:0]         m_rx_ready,
    input wire [`ICK_FAB_LANES*NODE_W-1:0]  m_rx_src,
    input wire [`ICK_FAB_LANES-1:0]         m_rx_eop,
    input wire [`ICK_FAB_LANES*DATA_W-1:0]  m_rx_data,
    input wire                              s_apb_psel,
    input wire                              s_apb_penable,
    input wire                              s_apb_pwrite,
    input wire [`ICK_FAB_APB_ADDR_W-1:0]    s_apb_paddr,
    input wire [31:0]                       s_apb_pwdata,
    input wire [31:0]                       s_apb_prdata,
    input wire                              s_apb_pready,
    input wire                              s_apb_pslverr
);

  localparam L         = `ICK_FAB_LANES;
  localparam PULSE_W   = 20;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // From the first edge with rst_n low, no port takes or offers a transfer.
  property p_quiet_in_reset;
    @(posedge clk) !rst_n |=> (s_tx_ready == '0 && s_link_ready == '0 && m_link_valid == '0 &&
                               m_rx_valid == '0 && m_credit == '0 && m_dest_up == '0);
  endproperty
  a_quiet_in_reset: assert property (p_quiet_in_reset);

  a_known_after_reset: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_tx_ready, s_link_ready, m_link_valid, m_rx_valid, m_credit, m_dest_up}));

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  genvar g;
  generate
    for (g = 0; g < L; g = g + 1) begin : g_lane
      // receive lane: a presented cell is held until taken
      a_rx_hold: assert property (@(posedge clk) disable iff (!rst_n)
          m_rx_valid[g] && !m_rx_ready[g] |=> m_rx_valid[g] &&
          $stable({m_rx_src[g*NODE_W +: NODE_W], m_rx_eop[g], m_rx_data[g*DATA_W +: DATA_W]}));

      // transmit lane: the testbench holds a presented cell
      a_tx_hold: assert property (@(posedge clk) disable iff (!rst_n)
          s_tx_valid[g] && !s_tx_ready[g] |=> s_tx_valid[g] &&
          $stable({s_tx_dest[g*NODE_W +: NODE_W], s_tx_eop[g], s_tx_data[g*DATA_W +: DATA_W]}));
    end

    for (g = 0; g < NUM_LINKS; g = g + 1) begin : g_link
      // Fields are read from the ports inside each property, so that every
      // simulator samples them at the clock edge like the ports themselves

      // link transmit: held until ready, unless the link stopped being usable
      // or the node stopped being active
      a_link_hold: assert property (@(posedge clk) disable iff (!rst_n)
          m_link_valid[g] && !m_link_ready[g] && node_active && (link_up[g] && cfg_link_enable[g]) && $past(link_up[g] && cfg_link_enable[g]) |=>
          m_link_valid[g] && $stable(m_link_word[g*LINK_W +: LINK_W]) || !(link_up[g] && cfg_link_enable[g]) || !$past(link_up[g] && cfg_link_enable[g], 2));

      // a link that has not been usable for two cycles gets no new word
      a_link_down_idle: assert property (@(posedge clk) disable iff (!rst_n)
          !(link_up[g] && cfg_link_enable[g]) && !$past(link_up[g] && cfg_link_enable[g]) && !$past(link_up[g] && cfg_link_enable[g], 2) |-> !m_link_valid[g]);

      // every word sent is a message of this node to another node
      a_link_word: assert property (@(posedge clk) disable iff (!rst_n)
          m_link_valid[g] |-> m_link_word[g*LINK_W +: 2] != `ICK_FAB_TYPE_NONE && m_link_word[g*LINK_W + 2 +: NODE_W] == cfg_node_id && m_link_word[g*LINK_W + 2 + NODE_W +: NODE_W] != cfg_node_id);

      // a node that is not active originates nothing
      a_link_inactive: assert property (@(posedge clk) disable iff (!rst_n)
          $rose(m_link_valid[g]) |-> node_active || $past(node_active));

      // every word held is dropped once the node stops being active
      a_link_inactive_empty: assert property (@(posedge clk) disable iff (!rst_n)
          !$past(node_active) |-> !m_link_valid[g]);

      // link receive: the fabric model holds a presented word
      a_in_hold: assert property (@(posedge clk) disable iff (!rst_n)
          s_link_valid[g] && !s_link_ready[g] |=> s_link_valid[g] && $stable(s_link_word[g*LINK_W +: LINK_W]) && $stable(s_link_error[g]));
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Credits and destination up
  // ---------------------------------------------------------------------------
  // Credits are given only while the flow is up, and never for the node's
  // own number.
  a_credit_up: assert property (@(posedge clk) disable iff (!rst_n) (m_credit & ~m_dest_up) == '0);

  a_own_never_up: assert property (@(posedge clk) disable iff (!rst_n) !m_dest_up[cfg_node_id]);

  // Credits outstanding at the upstream never exceed the window: pulses
  // since the flow came up, less the cells taken for it, are at most
  // LIMIT - SENT, and that is at most WINDOW.
  reg  [PULSE_W-1:0] outstanding_reg [0:NUM_NODES-1];
  reg  [NUM_NODES-1:0] over_window_reg;
  integer d;
  integer l;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (d = 0; d < NUM_NODES; d = d + 1) outstanding_reg[d] <= {PULSE_W{1'b0}};
      over_window_reg <= {NUM_NODES{1'b0}};
    end else begin
      for (d = 0; d < NUM_NODES; d = d + 1) begin : l_dest
        reg [PULSE_W-1:0] next;
        next = outstanding_reg[d] + m_credit[d];
        for (l = 0; l < L; l = l + 1)
          if (s_tx_valid[l] && s_tx_ready[l] && s_tx_dest[l*NODE_W +: NODE_W] == d[NODE_W-1:0] && next != 0) next = next - 1'b1;
        if (!m_dest_up[d]) next = {PULSE_W{1'b0}};
        outstanding_reg[d] <= next;
        over_window_reg[d] <= next > WINDOW;
      end
    end
  end

  a_credits_within_window: assert property (@(posedge clk) disable iff (!rst_n) over_window_reg == '0);

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  a_apb_known: assert property (@(posedge pclk) disable iff (!presetn) !$isunknown({s_apb_pready, s_apb_pslverr}));

  // low from the first edge with presetn low to one cycle after it rises
  a_apb_reset: assert property (@(posedge pclk) !presetn |=> !s_apb_pready && !s_apb_pslverr);

  a_apb_ready_in_access: assert property (@(posedge pclk) disable iff (!presetn)
      s_apb_pready |-> s_apb_psel && s_apb_penable);

  a_apb_rdata_known: assert property (@(posedge pclk) disable iff (!presetn)
      s_apb_pready && !s_apb_pwrite |-> !$isunknown(s_apb_prdata));

  a_apb_error_with_ready: assert property (@(posedge pclk) disable iff (!presetn)
      s_apb_pslverr |-> s_apb_pready);

  a_apb_master_hold: assert property (@(posedge pclk) disable iff (!presetn)
      s_apb_psel && !s_apb_pready |=> s_apb_psel && $stable({s_apb_pwrite, s_apb_paddr, s_apb_pwdata}));

endmodule
