// =============================================================================
// ick_tm_checker.sv : protocol and invariant checker bound to ick_tm
// =============================================================================
`include "ick_defs.vh"

module ick_tm_checker #(
`include "ick_params.vh"
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire                              presetn,
    input wire                              pclk,
    input wire [1:0]                        s_enq_valid,
    input wire [1:0]                        s_enq_ready,
    input wire [2*TAG_W-1:0]                s_enq_tag,
    input wire [2*LEN_W-1:0]                s_enq_length,
    input wire [2*NUM_PORTS-1:0]            s_enq_dest,
    input wire [2*CLASS_W-1:0]              s_enq_class,
    input wire [2*PORT_W-1:0]               s_enq_src_port,
    input wire [2*PRIO_W-1:0]               s_enq_src_prio,
    input wire [1:0]                        m_dec_valid,
    input wire [2*TAG_W-1:0]                m_dec_tag,
    input wire [2*NUM_PORTS-1:0]            m_dec_admit,
    input wire [1:0]                        m_grant_valid,
    input wire [1:0]                        m_grant_ready,
    input wire [2*TAG_W-1:0]                m_grant_tag,
    input wire [2*CELL_W-1:0]               m_grant_cell,
    input wire [1:0]                        m_grant_first,
    input wire [1:0]                        m_grant_last,
    input wire [1:0]                        m_deq_valid,
    input wire [2*PORT_W-1:0]               m_deq_port,
    input wire [2*CLASS_W-1:0]              m_deq_class,
    input wire [2*CELL_W-1:0]               m_deq_cell,
    input wire [1:0]                        m_deq_sop,
    input wire [1:0]                        m_deq_eop,
    input wire [NUM_GROUPS-1:0]             m_pause,
    input wire                              s_apb_pready,
    input wire                              s_apb_pslverr,
    input wire [COUNT_W-1:0]                obs_free_cells,
    input wire                              init_done
);

  // ---------------------------------------------------------------------------
  // Lane fields
  // ---------------------------------------------------------------------------
  wire [1:0] enq_fire   = s_enq_valid & s_enq_ready;
  wire [1:0] grant_fire = m_grant_valid & m_grant_ready;

  wire [TAG_W-1:0] enq_tag0 = s_enq_tag[0 +: TAG_W];
  wire [TAG_W-1:0] enq_tag1 = s_enq_tag[TAG_W +: TAG_W];
  wire [TAG_W-1:0] dec_tag0 = m_dec_tag[0 +: TAG_W];
  wire [TAG_W-1:0] dec_tag1 = m_dec_tag[TAG_W +: TAG_W];

  wire [TAG_W+LEN_W+NUM_PORTS+CLASS_W+PORT_W+PRIO_W-1:0] enq_desc0 =
      {s_enq_tag[0 +: TAG_W], s_enq_length[0 +: LEN_W], s_enq_dest[0 +: NUM_PORTS],
       s_enq_class[0 +: CLASS_W], s_enq_src_port[0 +: PORT_W], s_enq_src_prio[0 +: PRIO_W]};
  wire [TAG_W+LEN_W+NUM_PORTS+CLASS_W+PORT_W+PRIO_W-1:0] enq_desc1 =
      {s_enq_tag[TAG_W +: TAG_W], s_enq_length[LEN_W +: LEN_W], s_enq_dest[NUM_PORTS +: NUM_PORTS],
       s_enq_class[CLASS_W +: CLASS_W], s_enq_src_port[PORT_W +: PORT_W], s_enq_src_prio[PRIO_W +: PRIO_W]};
  wire [TAG_W+CELL_W+1:0] grant0 = {m_grant_tag[0 +: TAG_W], m_grant_cell[0 +: CELL_W],
                                    m_grant_first[0], m_grant_last[0]};
  wire [TAG_W+CELL_W+1:0] grant1 = {m_grant_tag[TAG_W +: TAG_W], m_grant_cell[CELL_W +: CELL_W],
                                    m_grant_first[1], m_grant_last[1]};

  // ---------------------------------------------------------------------------
  // Handshake stability
  // ---------------------------------------------------------------------------
  enq_hold0: assert property (@(posedge clk) disable iff (!rst_n)
      s_enq_valid[0] && !s_enq_ready[0] |=> s_enq_valid[0] && $stable(enq_desc0))
    else $error("[checker] enqueue lane 0 changed while waiting");
  enq_hold1: assert property (@(posedge clk) disable iff (!rst_n)
      s_enq_valid[1] && !s_enq_ready[1] |=> s_enq_valid[1] && $stable(enq_desc1))
    else $error("[checker] enqueue lane 1 changed while waiting");
  grant_hold0: assert property (@(posedge clk) disable iff (!rst_n)
      m_grant_valid[0] && !m_grant_ready[0] |=> m_grant_valid[0] && $stable(grant0))
    else $error("[checker] grant lane 0 changed while waiting");
  grant_hold1: assert property (@(posedge clk) disable iff (!rst_n)
      m_grant_valid[1] && !m_grant_ready[1] |=> m_grant_valid[1] && $stable(grant1))
    else $error("[checker] grant lane 1 changed while waiting");

  // ---------------------------------------------------------------------------
  // Decision latency
  // ---------------------------------------------------------------------------
  dec_latency0: assert property (@(posedge clk) disable iff (!rst_n)
      enq_fire[0] |-> ##5 m_dec_valid[0] && dec_tag0 == $past(enq_tag0, 5))
    else $error("[checker] lane 0 decision not five cycles after its handshake");
  dec_latency1: assert property (@(posedge clk) disable iff (!rst_n)
      enq_fire[1] |-> ##5 m_dec_valid[1] && dec_tag1 == $past(enq_tag1, 5))
    else $error("[checker] lane 1 decision not five cycles after its handshake");
  dec_cause0: assert property (@(posedge clk) disable iff (!rst_n)
      m_dec_valid[0] |-> $past(enq_fire[0], 5))
    else $error("[checker] lane 0 decision without a handshake five cycles before");
  dec_cause1: assert property (@(posedge clk) disable iff (!rst_n)
      m_dec_valid[1] |-> $past(enq_fire[1], 5))
    else $error("[checker] lane 1 decision without a handshake five cycles before");

  // ---------------------------------------------------------------------------
  // Reset behaviour
  // ---------------------------------------------------------------------------
  // Outputs are registered, so checks start in the second cycle of a reset
  reg [1:0] core_reset_age = 2'd0;
  reg [1:0] apb_reset_age  = 2'd0;

  always @(posedge clk)  core_reset_age <= rst_n   ? 2'd0 : (core_reset_age == 2'd3) ? 2'd3 : core_reset_age + 2'd1;
  always @(posedge pclk) apb_reset_age  <= presetn ? 2'd0 : (apb_reset_age == 2'd3)  ? 2'd3 : apb_reset_age + 2'd1;

  core_reset_quiet: assert property (@(posedge clk)
      !rst_n && core_reset_age != 0 |-> m_dec_valid == 0 && m_grant_valid == 0 && m_deq_valid == 0 &&
                                        m_pause == 0 && s_enq_ready == 0)
    else $error("[checker] output active during core reset");
  init_quiet: assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> s_enq_ready == 0 && m_deq_valid == 0 && m_grant_valid == 0)
    else $error("[checker] output active during initialization");
  apb_reset_quiet: assert property (@(posedge pclk)
      !presetn && apb_reset_age != 0 |-> !s_apb_pready && !s_apb_pslverr)
    else $error("[checker] APB response during APB reset");

  // ---------------------------------------------------------------------------
  // Dequeue rules
  // ---------------------------------------------------------------------------
  deq_ports_differ: assert property (@(posedge clk) disable iff (!rst_n)
      m_deq_valid == 2'b11 |-> m_deq_port[0 +: PORT_W] != m_deq_port[PORT_W +: PORT_W])
    else $error("[checker] both dequeue lanes carry one port");

  reg [NUM_PORTS-1:0]  in_copy;
  reg [CLASS_W-1:0]    copy_class [NUM_PORTS];

  always @(posedge clk) begin : copy_framing
    integer i;
    integer p;
    if (!rst_n) begin
      in_copy <= 0;
    end else begin
      for (i = 0; i < 2; i = i + 1)
        if (m_deq_valid[i]) begin
          p = m_deq_port[i*PORT_W +: PORT_W];
          if (m_deq_sop[i] && in_copy[p])
            $error("[checker] port %0d starts a copy inside another", p);
          if (!m_deq_sop[i] && !in_copy[p])
            $error("[checker] port %0d sends a cell outside a copy", p);
          if (!m_deq_sop[i] && in_copy[p] && copy_class[p] != m_deq_class[i*CLASS_W +: CLASS_W])
            $error("[checker] port %0d changes class inside a copy", p);
          in_copy[p]    <= !m_deq_eop[i];
          copy_class[p] <= m_deq_class[i*CLASS_W +: CLASS_W];
        end
    end
  end

  // ---------------------------------------------------------------------------
  // Pointer count: free pointers plus referenced pointers
  // ---------------------------------------------------------------------------
  int     copies_of_tag [int];
  int     cell_copies   [int];
  int     cell_departs  [int];
  longint held;
  int     release_d1;
  int     release_d2;

  always @(posedge clk) begin : pointer_count
    int released;
    if (!rst_n) begin
      copies_of_tag.delete();
      cell_copies.delete();
      cell_departs.delete();
      held       = 0;
      release_d1 = 0;
      release_d2 = 0;
    end else if (init_done) begin
      if (longint'(obs_free_cells) + held != NUM_CELLS)
        $error("[checker] free cells %0d plus referenced cells %0d is not %0d",
               obs_free_cells, held, NUM_CELLS);

      for (int i = 0; i < 2; i++)
        if (m_dec_valid[i])
          copies_of_tag[m_dec_tag[i*TAG_W +: TAG_W]] = $countones(m_dec_admit[i*NUM_PORTS +: NUM_PORTS]);

      released = 0;
      for (int i = 0; i < 2; i++)
        if (m_deq_valid[i]) begin
          automatic int ptr = m_deq_cell[i*CELL_W +: CELL_W];
          if (!cell_copies.exists(ptr))
            $error("[checker] dequeued pointer %0d was never granted", ptr);
          else begin
            cell_departs[ptr]++;
            if (cell_departs[ptr] == cell_copies[ptr]) begin
              released++;
              cell_copies.delete(ptr);
              cell_departs.delete(ptr);
            end
          end
        end

      held       = held - release_d2;
      release_d2 = release_d1;
      release_d1 = released;

      for (int i = 0; i < 2; i++)
        if (grant_fire[i]) begin
          automatic int tag  = m_grant_tag[i*TAG_W +: TAG_W];
          automatic int ptr  = m_grant_cell[i*CELL_W +: CELL_W];
          if (cell_copies.exists(ptr))
            $error("[checker] pointer %0d granted while referenced", ptr);
          cell_copies[ptr]  = copies_of_tag.exists(tag) ? copies_of_tag[tag] : 1;
          cell_departs[ptr] = 0;
          held++;
        end
    end
  end

endmodule
