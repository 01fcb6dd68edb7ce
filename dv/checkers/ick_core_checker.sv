// =============================================================================
// ick_core_checker.sv : end-to-end cell ownership and order checker
// =============================================================================
`include "ick_defs.vh"

module ick_core_checker #(
`include "ick_params.vh"
    ,
    parameter DEQ_BOUND = 0,
    parameter STREAM_CHECKS = 0,
    parameter CELL_WALK = 1
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire [       `ICK_LANES-1:0] s_enq_valid,
    input wire [       `ICK_LANES-1:0] s_enq_ready,
    input wire [ `ICK_LANES*LEN_W-1:0] s_enq_length,
    input wire [`ICK_LANES*CLASS_W-1:0] s_enq_class,
    input wire [       `ICK_LANES-1:0] m_dec_valid,
    input wire [`ICK_LANES*NUM_PORTS-1:0] m_dec_admit,
    input wire [       `ICK_LANES-1:0] m_grant_valid,
    input wire [       `ICK_LANES-1:0] m_grant_ready,
    input wire [`ICK_LANES*CELL_W-1:0] m_grant_cell,
    input wire [       `ICK_LANES-1:0] m_grant_first,
    input wire [       `ICK_LANES-1:0] m_grant_last,
    input wire [       `ICK_LANES-1:0] m_deq_valid,
    input wire [`ICK_LANES*PORT_W-1:0] m_deq_port,
    input wire [`ICK_LANES*CLASS_W-1:0] m_deq_class,
    input wire [`ICK_LANES*CELL_W-1:0] m_deq_cell,
    input wire [       `ICK_LANES-1:0] m_deq_sop,
    input wire [       `ICK_LANES-1:0] m_deq_eop,
    input wire [NUM_PORTS*CREDIT_W-1:0] port_credit,
    input wire [NUM_QUEUES*QUANTUM_W-1:0] cfg_quantum,
    input wire [          COUNT_W-1:0] obs_free_cells,
    input wire                         init_done,
    input wire [`ICK_LANES*COPY_W-1:0] deq_copies,
    input wire [       `ICK_LANES-1:0] rel_valid,
    input wire [       `ICK_LANES-1:0] rel_last,
    input wire [`ICK_LANES*CELL_W-1:0] rel_cell
);

  // ---------------------------------------------------------------------------
  // Model sizes
  // ---------------------------------------------------------------------------
  // Admitted cells not yet released never exceed NUM_CELLS (a_cells_admitted),
  // so a queue holds at most NUM_CELLS packets and the low CELL_W bits of an
  // arrival number tell them apart. The number carries one bit more, because
  // a queue holding exactly NUM_CELLS packets would otherwise look empty.
  // Each packet waiting for grants owes at least one cell, which bounds the
  // lane lists to NUM_CELLS entries as well.
  localparam L       = `ICK_LANES;
  localparam ORDER_W = CELL_W + 1;
  localparam ORDERS  = NUM_CELLS;
  localparam DEPTH   = NUM_CELLS;
  localparam OWED_W  = COUNT_W + 1;
  localparam WAIT_W  = 16;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  reg                   armed = 1'b0;

  // Descriptor fields carried to the decision
  reg [L*(LEN_W+CLASS_W)-1:0] enq_d1;
  reg [L*(LEN_W+CLASS_W)-1:0] enq_d2;
  reg [L*(LEN_W+CLASS_W)-1:0] enq_d3;
  reg [L*(LEN_W+CLASS_W)-1:0] enq_d4;
  reg [L*(LEN_W+CLASS_W)-1:0] enq_d5;

  // Admitted packets waiting for grants, one list per lane
  reg [LEN_W-1:0]       list_length [L*DEPTH];
  reg [NUM_PORTS-1:0]   list_dest   [L*DEPTH];
  reg [CLASS_W-1:0]     list_class  [L*DEPTH];
  reg [ORDER_W-1:0]     list_order  [L*DEPTH*NUM_PORTS];
  reg [CELL_W-1:0]      list_wr     [L];
  reg [CELL_W-1:0]      list_rd     [L];
  reg [COUNT_W-1:0]     list_count  [L];
  reg [LEN_W-1:0]       list_granted[L];
  reg [OWED_W-1:0]      owed        [L];

  // Queues
  reg [ORDER_W-1:0]     next_order  [NUM_QUEUES];
  reg [ORDER_W-1:0]     head_order  [NUM_QUEUES];
  reg [LEN_W-1:0]       head_index  [NUM_QUEUES];
  reg                   complete    [NUM_QUEUES*ORDERS];

  // Cells
  reg                   held        [NUM_CELLS];
  reg                   pending     [NUM_CELLS*NUM_PORTS];
  reg [ORDER_W-1:0]     cell_order  [NUM_CELLS*NUM_PORTS];
  reg [COPY_W-1:0]      cell_left   [NUM_CELLS];
  reg [COPY_W-1:0]      cell_copies [NUM_CELLS];
  reg [CLASS_W-1:0]     cell_class  [NUM_CELLS];
  reg [LEN_W-1:0]       cell_index  [NUM_CELLS];
  reg                   cell_last   [NUM_CELLS];
  reg [COUNT_W-1:0]     held_count;

  // Releases two cycles after the last departure
  reg [L-1:0]           release_d1;
  reg [L-1:0]           release_d2;
  reg [L*CELL_W-1:0]    release_cell_d1;
  reg [L*CELL_W-1:0]    release_cell_d2;

  // Progress
  reg [NUM_PORTS*WAIT_W-1:0] wait_count;

  wire live = armed && rst_n && init_done;

  // ---------------------------------------------------------------------------
  // Decisions
  // ---------------------------------------------------------------------------
  reg [L-1:0]               decided;
  reg [L*NUM_PORTS-1:0]     dec_dest;
  reg [L*LEN_W-1:0]         dec_length;
  reg [L*CLASS_W-1:0]       dec_class;
  reg [L*NUM_PORTS*ORDER_W-1:0] dec_order;

  always_comb begin
    integer i;
    integer p;
    decided    = {L{1'b0}};
    dec_dest   = {(L * NUM_PORTS) {1'b0}};
    dec_length = {(L * LEN_W) {1'b0}};
    dec_class  = {(L * CLASS_W) {1'b0}};
    dec_order  = {(L * NUM_PORTS * ORDER_W) {1'b0}};
    for (i = 0; i < L; i = i + 1) begin
      dec_dest[i*NUM_PORTS+:NUM_PORTS] = m_dec_admit[i*NUM_PORTS+:NUM_PORTS];
      decided[i] = live && m_dec_valid[i] && (dec_dest[i*NUM_PORTS+:NUM_PORTS] != 0);
      dec_length[i*LEN_W+:LEN_W] = enq_d5[i*(LEN_W+CLASS_W)+CLASS_W+:LEN_W];
      dec_class[i*CLASS_W+:CLASS_W] = enq_d5[i*(LEN_W+CLASS_W)+:CLASS_W];
    end

    // Lane 0 takes the lower arrival number in a queue both lanes share
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      dec_order[p*ORDER_W+:ORDER_W] =
          next_order[p*NUM_CLASSES+dec_class[0+:CLASS_W]];
      dec_order[(NUM_PORTS+p)*ORDER_W+:ORDER_W] =
          next_order[p*NUM_CLASSES+dec_class[CLASS_W+:CLASS_W]] +
          ((decided[0] && dec_dest[p] && dec_class[0+:CLASS_W] == dec_class[CLASS_W+:CLASS_W]) ?
           1'b1 : 1'b0);
    end
  end

  // ---------------------------------------------------------------------------
  // Grants
  // ---------------------------------------------------------------------------
  // A packet can be granted in its decision cycle, before it reaches its list.
  wire [L-1:0]              grant_fire = m_grant_valid & m_grant_ready;
  reg  [L-1:0]              current;
  reg  [L-1:0]              bypass;
  reg  [L*LEN_W-1:0]        cur_length;
  reg  [L*NUM_PORTS-1:0]    cur_dest;
  reg  [L*CLASS_W-1:0]      cur_class;
  reg  [L*NUM_PORTS*ORDER_W-1:0] cur_order;
  reg  [L*LEN_W-1:0]        cur_index;
  reg  [L-1:0]              cur_last;
  reg  [L-1:0]              grant_held;
  reg  [L-1:0]              grant_framed;

  always_comb begin
    integer i;
    integer p;
    integer slot;
    current      = {L{1'b0}};
    bypass       = {L{1'b0}};
    cur_length   = {(L * LEN_W) {1'b0}};
    cur_dest     = {(L * NUM_PORTS) {1'b0}};
    cur_class    = {(L * CLASS_W) {1'b0}};
    cur_order    = {(L * NUM_PORTS * ORDER_W) {1'b0}};
    cur_index    = {(L * LEN_W) {1'b0}};
    cur_last     = {L{1'b0}};
    grant_held   = {L{1'b0}};
    grant_framed = {L{1'b0}};
    for (i = 0; i < L; i = i + 1) begin
      slot = i * DEPTH + list_rd[i];
      bypass[i]  = (list_count[i] == 0);
      current[i] = !bypass[i] || decided[i];
      if (bypass[i]) begin
        cur_length[i*LEN_W+:LEN_W] = dec_length[i*LEN_W+:LEN_W];
        cur_dest[i*NUM_PORTS+:NUM_PORTS] = dec_dest[i*NUM_PORTS+:NUM_PORTS];
        cur_class[i*CLASS_W+:CLASS_W] = dec_class[i*CLASS_W+:CLASS_W];
        for (p = 0; p < NUM_PORTS; p = p + 1)
          cur_order[(i*NUM_PORTS+p)*ORDER_W+:ORDER_W] = dec_order[(i*NUM_PORTS+p)*ORDER_W+:ORDER_W];
      end else begin
        cur_length[i*LEN_W+:LEN_W] = list_length[slot];
        cur_dest[i*NUM_PORTS+:NUM_PORTS] = list_dest[slot];
        cur_class[i*CLASS_W+:CLASS_W] = list_class[slot];
        for (p = 0; p < NUM_PORTS; p = p + 1)
          cur_order[(i*NUM_PORTS+p)*ORDER_W+:ORDER_W] = list_order[slot*NUM_PORTS+p];
      end
      cur_index[i*LEN_W+:LEN_W] = list_granted[i];
      cur_last[i] = (list_granted[i] + 1'b1 == cur_length[i*LEN_W+:LEN_W]);
      grant_held[i] = held[m_grant_cell[i*CELL_W+:CELL_W]];
      grant_framed[i] = (m_grant_first[i] == (list_granted[i] == 0)) && (m_grant_last[i] == cur_last[i]);
    end
  end

  // ---------------------------------------------------------------------------
  // Dequeues
  // ---------------------------------------------------------------------------
  reg [L-1:0]               deq_owned;
  reg [L-1:0]               deq_in_order;
  reg [L-1:0]               deq_whole;
  reg [L-1:0]               deq_framed;
  reg [L-1:0]               deq_done;
  reg [L*QUEUE_W-1:0]       deq_queue;
  reg [NUM_PORTS-1:0]       port_sent;
  reg [NUM_PORTS-1:0]       port_waiting;
  reg [NUM_PORTS-1:0]       port_counted;
  reg [NUM_PORTS-1:0]       port_bounded;

  wire same_cell = (&m_deq_valid) && (m_deq_cell[0+:CELL_W] == m_deq_cell[CELL_W+:CELL_W]);

  always_comb begin
    integer i;
    integer p;
    integer k;
    integer pointer;
    integer queue;
    deq_owned    = {L{1'b0}};
    deq_in_order = {L{1'b0}};
    deq_whole    = {L{1'b0}};
    deq_framed   = {L{1'b0}};
    deq_queue    = {(L * QUEUE_W) {1'b0}};
    for (i = 0; i < L; i = i + 1) begin
      pointer  = m_deq_cell[i*CELL_W+:CELL_W];
      p     = m_deq_port[i*PORT_W+:PORT_W];
      queue = p * NUM_CLASSES + m_deq_class[i*CLASS_W+:CLASS_W];
      deq_queue[i*QUEUE_W+:QUEUE_W] = queue[QUEUE_W-1:0];
      deq_owned[i] = held[pointer] && pending[pointer*NUM_PORTS+p] &&
                     (cell_class[pointer] == m_deq_class[i*CLASS_W+:CLASS_W]);
      deq_in_order[i] = (cell_order[pointer*NUM_PORTS+p] == head_order[queue]) &&
                        (cell_index[pointer] == head_index[queue]);
      deq_whole[i] = (head_order[queue] != next_order[queue]) &&
                     complete[queue*ORDERS+head_order[queue][CELL_W-1:0]];
      deq_framed[i] = (m_deq_sop[i] == (cell_index[pointer] == 0)) && (m_deq_eop[i] == cell_last[pointer]);
    end

    // Two copies of one cell leaving together count twice and release once
    deq_done[0] = m_deq_valid[0] &&
                  (cell_left[m_deq_cell[0+:CELL_W]] == (same_cell ? 2 : 1));
    deq_done[1] = m_deq_valid[1] && !same_cell && (cell_left[m_deq_cell[CELL_W+:CELL_W]] == 1);

    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      port_sent[p] = 1'b0;
      port_waiting[p] = 1'b0;
      port_counted[p] = port_credit[p*CREDIT_W+:CREDIT_W] != {CREDIT_W{1'b0}};
      port_bounded[p] = 1'b1;
      for (i = 0; i < L; i = i + 1)
        if (m_deq_valid[i] && m_deq_port[i*PORT_W+:PORT_W] == p) port_sent[p] = 1'b1;
      for (k = 0; k < NUM_CLASSES; k = k + 1) begin
        if (head_order[p*NUM_CLASSES+k] != next_order[p*NUM_CLASSES+k] &&
            complete[(p*NUM_CLASSES+k)*ORDERS+head_order[p*NUM_CLASSES+k][CELL_W-1:0]])
          port_waiting[p] = 1'b1;
        if (cfg_quantum[(p*NUM_CLASSES+k)*QUANTUM_W+:QUANTUM_W] < MAX_PKT_CELLS) port_bounded[p] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Model update
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    integer i;
    integer p;
    integer q;
    integer pointer;
    integer slot;
    integer queue;

    if (!rst_n) armed <= 1'b1;

    enq_d1 <= {s_enq_length[LEN_W+:LEN_W], s_enq_class[CLASS_W+:CLASS_W],
               s_enq_length[0+:LEN_W], s_enq_class[0+:CLASS_W]};
    enq_d2 <= enq_d1;
    enq_d3 <= enq_d2;
    enq_d4 <= enq_d3;
    enq_d5 <= enq_d4;

    if (!rst_n)
      for (pointer = 0; pointer < NUM_CELLS; pointer = pointer + 1) held[pointer] <= 1'b0;

    if (!live) begin
      for (i = 0; i < L; i = i + 1) begin
        list_wr[i]      <= {CELL_W{1'b0}};
        list_rd[i]      <= {CELL_W{1'b0}};
        list_count[i]   <= {COUNT_W{1'b0}};
        list_granted[i] <= {LEN_W{1'b0}};
        owed[i]         <= {OWED_W{1'b0}};
      end
      for (q = 0; q < NUM_QUEUES; q = q + 1) begin
        next_order[q] <= {ORDER_W{1'b0}};
        head_order[q] <= {ORDER_W{1'b0}};
        head_index[q] <= {LEN_W{1'b0}};
      end
      wait_count <= {(NUM_PORTS * WAIT_W) {1'b0}};
      held_count <= {COUNT_W{1'b0}};
      release_d1 <= {L{1'b0}};
      release_d2 <= {L{1'b0}};
    end else begin
      // Releases
      release_d1      <= deq_done;
      release_d2      <= release_d1;
      release_cell_d1 <= m_deq_cell;
      release_cell_d2 <= release_cell_d1;
      for (i = 0; i < L; i = i + 1)
        if (release_d2[i]) held[release_cell_d2[i*CELL_W+:CELL_W]] <= 1'b0;
      held_count <= held_count + grant_fire[0] + grant_fire[1] - release_d2[0] - release_d2[1];

      // Decisions
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        queue = p * NUM_CLASSES + dec_class[0+:CLASS_W];
        if (decided[0] && dec_dest[p]) next_order[queue] <= dec_order[p*ORDER_W+:ORDER_W] + 1'b1;
        queue = p * NUM_CLASSES + dec_class[CLASS_W+:CLASS_W];
        if (decided[1] && dec_dest[NUM_PORTS+p])
          next_order[queue] <= dec_order[(NUM_PORTS+p)*ORDER_W+:ORDER_W] + 1'b1;
      end

      for (i = 0; i < L; i = i + 1) begin
        // A packet fully granted in its decision cycle is complete at once
        if (decided[i])
          for (p = 0; p < NUM_PORTS; p = p + 1)
            if (dec_dest[i*NUM_PORTS+p])
              complete[(p*NUM_CLASSES+dec_class[i*CLASS_W+:CLASS_W])*ORDERS +
                       dec_order[(i*NUM_PORTS+p)*ORDER_W+:CELL_W]] <=
                  bypass[i] && grant_fire[i] && cur_last[i];

        if (decided[i] && !(bypass[i] && grant_fire[i] && cur_last[i])) begin
          slot = i * DEPTH + list_wr[i];
          list_length[slot] <= dec_length[i*LEN_W+:LEN_W];
          list_dest[slot]   <= dec_dest[i*NUM_PORTS+:NUM_PORTS];
          list_class[slot]  <= dec_class[i*CLASS_W+:CLASS_W];
          for (p = 0; p < NUM_PORTS; p = p + 1)
            list_order[slot*NUM_PORTS+p] <= dec_order[(i*NUM_PORTS+p)*ORDER_W+:ORDER_W];
          list_wr[i] <= list_wr[i] + 1'b1;
        end

        owed[i] <= owed[i] + (decided[i] ? dec_length[i*LEN_W+:LEN_W] : 1'b0) - grant_fire[i];
        list_count[i] <= list_count[i] + (decided[i] && !(bypass[i] && grant_fire[i] && cur_last[i])) -
                         (!bypass[i] && grant_fire[i] && cur_last[i]);
      end

      // Grants
      for (i = 0; i < L; i = i + 1)
        if (grant_fire[i]) begin
          pointer = m_grant_cell[i*CELL_W+:CELL_W];
          held[pointer]       <= 1'b1;
          cell_left[pointer]  <= COPY_W'($countones(cur_dest[i*NUM_PORTS+:NUM_PORTS]));
          cell_copies[pointer] <= COPY_W'($countones(cur_dest[i*NUM_PORTS+:NUM_PORTS]));
          cell_class[pointer] <= cur_class[i*CLASS_W+:CLASS_W];
          cell_index[pointer] <= cur_index[i*LEN_W+:LEN_W];
          cell_last[pointer]  <= cur_last[i];
          for (p = 0; p < NUM_PORTS; p = p + 1) begin
            pending[pointer*NUM_PORTS+p]    <= cur_dest[i*NUM_PORTS+p];
            cell_order[pointer*NUM_PORTS+p] <= cur_order[(i*NUM_PORTS+p)*ORDER_W+:ORDER_W];
          end
          list_granted[i] <= cur_last[i] ? {LEN_W{1'b0}} : list_granted[i] + 1'b1;
          if (cur_last[i]) begin
            if (!bypass[i]) list_rd[i] <= list_rd[i] + 1'b1;
            if (!bypass[i])
              for (p = 0; p < NUM_PORTS; p = p + 1)
                if (cur_dest[i*NUM_PORTS+p])
                  complete[(p*NUM_CLASSES+cur_class[i*CLASS_W+:CLASS_W])*ORDERS +
                           cur_order[(i*NUM_PORTS+p)*ORDER_W+:CELL_W]] <= 1'b1;
          end
        end

      // Dequeues
      for (i = 0; i < L; i = i + 1)
        if (m_deq_valid[i]) begin
          pointer  = m_deq_cell[i*CELL_W+:CELL_W];
          p     = m_deq_port[i*PORT_W+:PORT_W];
          queue = deq_queue[i*QUEUE_W+:QUEUE_W];
          pending[pointer*NUM_PORTS+p] <= 1'b0;
          head_index[queue] <= cell_last[pointer] ? {LEN_W{1'b0}} : cell_index[pointer] + 1'b1;
          if (cell_last[pointer]) head_order[queue] <= head_order[queue] + 1'b1;
        end
      if (m_deq_valid[0])
        cell_left[m_deq_cell[0+:CELL_W]] <= cell_left[m_deq_cell[0+:CELL_W]] - (same_cell ? 2 : 1);
      if (m_deq_valid[1] && !same_cell)
        cell_left[m_deq_cell[CELL_W+:CELL_W]] <= cell_left[m_deq_cell[CELL_W+:CELL_W]] - 1'b1;

      // Port waits with a whole packet and a credit
      for (p = 0; p < NUM_PORTS; p = p + 1)
        if (port_sent[p] || !port_waiting[p] || !port_bounded[p])
          wait_count[p*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
        else if (port_counted[p] && wait_count[p*WAIT_W+:WAIT_W] != {WAIT_W{1'b1}})
          wait_count[p*WAIT_W+:WAIT_W] <= wait_count[p*WAIT_W+:WAIT_W] + 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  wire [CELL_W-1:0] grant_cell_0 = m_grant_cell[0+:CELL_W];
  wire [CELL_W-1:0] grant_cell_1 = m_grant_cell[CELL_W+:CELL_W];
  wire [OWED_W+1:0] admitted_cells = owed[0] + owed[1] + held_count;

  // ---------------------------------------------------------------------------
  // Cell count
  // ---------------------------------------------------------------------------
  a_cells_conserved :
  assert property (@(posedge clk) !live || (obs_free_cells + held_count == NUM_CELLS));

  a_cells_admitted :
  assert property (@(posedge clk) !live || (admitted_cells <= NUM_CELLS));

  // ---------------------------------------------------------------------------
  // Exclusive grants
  // ---------------------------------------------------------------------------
  a_grant_free_0 :
  assert property (@(posedge clk) !live || !m_grant_valid[0] || !grant_held[0]);

  a_grant_free_1 :
  assert property (@(posedge clk) !live || !m_grant_valid[1] || !grant_held[1]);

  a_grant_lanes_differ :
  assert property (@(posedge clk) !live || !(&m_grant_valid) || (grant_cell_0 != grant_cell_1));

  // ---------------------------------------------------------------------------
  // Grants belong to admitted packets
  // ---------------------------------------------------------------------------
  a_grant_owed_0 :
  assert property (@(posedge clk) !live || !grant_fire[0] || (current[0] && grant_framed[0]));

  a_grant_owed_1 :
  assert property (@(posedge clk) !live || !grant_fire[1] || (current[1] && grant_framed[1]));

  // ---------------------------------------------------------------------------
  // Departures once per admitted destination
  // ---------------------------------------------------------------------------
  a_deq_owned_0 :
  assert property (@(posedge clk) !live || !m_deq_valid[0] || deq_owned[0]);

  a_deq_owned_1 :
  assert property (@(posedge clk) !live || !m_deq_valid[1] || deq_owned[1]);

  a_deq_ports_differ :
  assert property (@(posedge clk)
      !live || !(&m_deq_valid) || (m_deq_port[0+:PORT_W] != m_deq_port[PORT_W+:PORT_W]));

  // ---------------------------------------------------------------------------
  // Queue order
  // ---------------------------------------------------------------------------
  a_deq_order_0 :
  assert property (@(posedge clk)
      !live || !m_deq_valid[0] || (deq_in_order[0] && deq_whole[0] && deq_framed[0]));

  a_deq_order_1 :
  assert property (@(posedge clk)
      !live || !m_deq_valid[1] || (deq_in_order[1] && deq_whole[1] && deq_framed[1]));

  // ---------------------------------------------------------------------------
  // Model invariants
  // ---------------------------------------------------------------------------
  // These tie the model to itself, so an induction step can start only from
  // a model state that a run can reach.
  reg [COUNT_W-1:0] held_total;
  reg               copies_match;
  reg               releases_held;
  reg               releases_distinct;

  wire [4*CELL_W-1:0] release_cells = {release_cell_d2, release_cell_d1};
  wire [3:0]          release_valid = {release_d2, release_d1};

  always_comb begin
    integer entry;
    integer other;
    reg [CELL_W-1:0] entry_cell;
    releases_held     = 1'b1;
    releases_distinct = 1'b1;
    for (entry = 0; entry < 4; entry = entry + 1) begin
      entry_cell = release_cells[entry*CELL_W+:CELL_W];
      if (release_valid[entry] && !(held[entry_cell] && cell_left[entry_cell] == 0)) releases_held = 1'b0;
      for (other = entry + 1; other < 4; other = other + 1)
        if (release_valid[entry] && release_valid[other] &&
            entry_cell == release_cells[other*CELL_W+:CELL_W])
          releases_distinct = 1'b0;
    end
  end

  generate
    if (CELL_WALK) begin : g_cell_walk
      // Every cell, every cycle, as the proofs need
      always_comb begin
        integer pointer;
        integer p;
        reg [COPY_W-1:0] ports_left;
        held_total   = {COUNT_W{1'b0}};
        copies_match = 1'b1;
        for (pointer = 0; pointer < NUM_CELLS; pointer = pointer + 1) begin
          held_total = held_total + held[pointer];
          ports_left = {COPY_W{1'b0}};
          for (p = 0; p < NUM_PORTS; p = p + 1) ports_left = ports_left + pending[pointer*NUM_PORTS+p];
          if (held[pointer] && (cell_left[pointer] != ports_left || cell_left[pointer] > cell_copies[pointer]))
            copies_match = 1'b0;
        end
      end
    end else begin : g_cell_changes
      // -----------------------------------------------------------------------
      // Cells changed by each edge
      // -----------------------------------------------------------------------
      // A run from reset gives the same totals as the walk when only the
      // cells written at each edge are looked at again. An edge writes at
      // most six: two releases, two grants and two dequeues. Their held bit
      // and copy rule from before the edge are kept, and the totals move by
      // the difference. This does not hold for an induction step, which can
      // start from any state.
      localparam CHANGES = 3 * L;

      wire [CHANGES*CELL_W-1:0] next_cell  = {m_deq_cell, m_grant_cell, release_cell_d2};
      wire [CHANGES-1:0]        next_write = live ? {m_deq_valid, grant_fire, release_d2} : {CHANGES{1'b0}};

      reg  [CHANGES-1:0]        written;
      reg  [CHANGES*CELL_W-1:0] written_cell;
      reg  [CHANGES-1:0]        written_held;
      reg  [CHANGES-1:0]        written_broken;
      reg  [COUNT_W-1:0]        held_sum;
      reg  [COUNT_W-1:0]        broken_sum;

      // Held bit and broken copy rule of the cells about to be written
      // (low half) and of the cells just written (high half)
      wire [2*CHANGES*CELL_W-1:0] look_cell = {written_cell, next_cell};
      reg  [2*CHANGES-1:0]        look_held;
      reg  [2*CHANGES-1:0]        look_broken;
      reg  [COUNT_W-1:0]          broken_total;

      always_comb begin
        integer look;
        integer change;
        integer other;
        integer pointer;
        integer p;
        reg first;
        reg [COPY_W-1:0] ports_left;
        for (look = 0; look < 2 * CHANGES; look = look + 1) begin
          pointer    = look_cell[look*CELL_W+:CELL_W];
          ports_left = {COPY_W{1'b0}};
          for (p = 0; p < NUM_PORTS; p = p + 1) ports_left = ports_left + pending[pointer*NUM_PORTS+p];
          look_held[look]   = held[pointer];
          look_broken[look] = held[pointer] &&
                              (cell_left[pointer] != ports_left || cell_left[pointer] > cell_copies[pointer]);
        end

        held_total   = held_sum;
        broken_total = broken_sum;
        for (change = 0; change < CHANGES; change = change + 1) begin
          first = 1'b1;
          for (other = 0; other < change; other = other + 1)
            if (written[other] && written_cell[other*CELL_W+:CELL_W] == written_cell[change*CELL_W+:CELL_W])
              first = 1'b0;
          if (written[change] && first) begin
            held_total   = held_total + look_held[CHANGES+change] - written_held[change];
            broken_total = broken_total + look_broken[CHANGES+change] - written_broken[change];
          end
        end
        copies_match = (broken_total == {COUNT_W{1'b0}});
      end

      // A reset clears every held bit, and with it every broken rule
      always @(posedge clk) begin
        if (!rst_n) begin
          written    <= {CHANGES{1'b0}};
          held_sum   <= {COUNT_W{1'b0}};
          broken_sum <= {COUNT_W{1'b0}};
        end else begin
          written        <= next_write;
          written_cell   <= next_cell;
          written_held   <= look_held[CHANGES-1:0];
          written_broken <= look_broken[CHANGES-1:0];
          held_sum       <= held_total;
          broken_sum     <= broken_total;
        end
      end
    end
  endgenerate

  a_model_held :
  assert property (@(posedge clk) !live || (held_total == held_count));

  a_model_copies :
  assert property (@(posedge clk) !live || copies_match);

  a_model_release :
  assert property (@(posedge clk) !live || (releases_held && releases_distinct));

  // ---------------------------------------------------------------------------
  // Internal streams
  // ---------------------------------------------------------------------------
  // Copy counts on the dequeue stream and the release stream back to the free
  // cells. STREAM_CHECKS is set where the bind connects these nets.
  // The admitted copies are read into an unpacked array, which a simulator
  // samples for the assertion in place of the whole cell_copies array.
  reg  [COPY_W-1:0] deq_cell_copies [L];
  reg  [L-1:0]      copies_known;
  wire [L-1:0]      released = rel_valid & rel_last;

  always_comb begin
    integer i;
    for (i = 0; i < L; i = i + 1) begin
      deq_cell_copies[i] = cell_copies[m_deq_cell[i*CELL_W+:CELL_W]];
      copies_known[i]    = !m_deq_valid[i] || deq_copies[i*COPY_W+:COPY_W] == deq_cell_copies[i];
    end
  end

  wire release_matched = (released == release_d2) &&
      (!released[0] || rel_cell[0+:CELL_W] == release_cell_d2[0+:CELL_W]) &&
      (!released[1] || rel_cell[CELL_W+:CELL_W] == release_cell_d2[CELL_W+:CELL_W]);

  wire deq_banks_apart = !(&m_deq_valid) ||
      deq_copies[0+:COPY_W] < 2 || deq_copies[COPY_W+:COPY_W] < 2 ||
      m_deq_cell[0+:CELL_W] == m_deq_cell[CELL_W+:CELL_W] ||
      m_deq_cell[0+:BANK_W] != m_deq_cell[CELL_W+:BANK_W];

  a_deq_copies :
  assert property (@(posedge clk) STREAM_CHECKS == 0 || !live || (&copies_known));

  a_deq_banks_differ :
  assert property (@(posedge clk) STREAM_CHECKS == 0 || !live || deq_banks_apart);

  a_release_matched :
  assert property (@(posedge clk) STREAM_CHECKS == 0 || !live || release_matched);

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  // A bound of zero leaves progress unchecked. The dequeue bound of the
  // specification holds only at two ports with one class each, so the proof
  // harness sets it and the 16-port testbench leaves it at zero. A wait
  // counts the cycles in which the port's credit counter is not zero, and
  // restarts while a quantum of the port is below MAX_PKT_CELLS, because a
  // deficit of 1 - MAX_PKT_CELLS then takes more than one refill.
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_progress
      a_deq_progress :
      assert property (@(posedge clk) !live || DEQ_BOUND == 0 || (wait_count[port*WAIT_W+:WAIT_W] <= DEQ_BOUND));
    end
  endgenerate

endmodule
