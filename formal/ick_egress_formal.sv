// =============================================================================
// ick_egress_formal.sv : egress cell walk proof harness
// =============================================================================
`include "ick_defs.vh"

module ick_egress_formal (
    input wire        clk,
    input wire        rst_n,
    input wire [ 1:0] s_credit,
    input wire [ 1:0] q_ready,
    input wire [ 5:0] rm_first_cell,
    input wire [ 3:0] rm_length,
    input wire [ 3:0] rm_copies,
    input wire [ 1:0] rm_charge,
    input wire [ 3:0] rm_group,
    input wire [23:0] link_table
);

  // ---------------------------------------------------------------------------
  // Geometry under proof
  // ---------------------------------------------------------------------------
  localparam NUM_PORTS = 2;
  localparam NUM_CLASSES = 1;
  localparam NUM_CELLS = 8;
  localparam MAX_PKT_CELLS = 3;
  localparam DESC_PER_POOL = 8;
  localparam NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam PORT_W = 1;
  localparam CLASS_W = 1;
  localparam QUEUE_W = 2;
  localparam GROUP_W = 2;
  localparam CELL_W = 3;
  localparam LEN_W = 2;
  localparam COPY_W = 2;
  localparam L = `ICK_LANES;
  localparam NUM_BANKS = `ICK_BANKS;
  localparam LEVEL_W = `ICK_LEVEL_W;

  // ---------------------------------------------------------------------------
  // Block under proof
  // ---------------------------------------------------------------------------
  // The configuration is the reset value of the register map: level 0, a
  // quantum of 64 cells and a credit limit of 32 on every port. The walk
  // checker is bound into the unit by its own file.
  wire [               L-1:0] rm_valid;
  wire [       L*QUEUE_W-1:0] rm_queue;
  wire [       NUM_BANKS-1:0] lnk_rd_en;
  wire [NUM_BANKS*CELL_W-1:0] lnk_rd_addr;
  wire [NUM_BANKS*CELL_W-1:0] lnk_rd_data;
  wire [               L-1:0] m_deq_valid;
  wire [        L*PORT_W-1:0] m_deq_port;
  wire [       L*CLASS_W-1:0] m_deq_class;
  wire [        L*CELL_W-1:0] m_deq_cell;
  wire [               L-1:0] m_deq_sop;
  wire [               L-1:0] m_deq_eop;
  wire [        L*COPY_W-1:0] deq_copies;
  wire [               L-1:0] deq_charge;
  wire [       L*GROUP_W-1:0] deq_group;
  wire [       NUM_PORTS-1:0] err_credit_overflow;

  ick_egress #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_credit           (s_credit),
      .cfg_level          ({(NUM_QUEUES * LEVEL_W) {1'b0}}),
      .cfg_quantum        ({NUM_QUEUES{8'd64}}),
      .cfg_credit_limit   ({NUM_PORTS{8'd32}}),
      .q_ready            (q_ready),
      .rm_valid           (rm_valid),
      .rm_queue           (rm_queue),
      .rm_first_cell      (rm_first_cell),
      .rm_length          (rm_length),
      .rm_copies          (rm_copies),
      .rm_charge          (rm_charge),
      .rm_group           (rm_group),
      .lnk_rd_en          (lnk_rd_en),
      .lnk_rd_addr        (lnk_rd_addr),
      .lnk_rd_data        (lnk_rd_data),
      .m_deq_valid        (m_deq_valid),
      .m_deq_port         (m_deq_port),
      .m_deq_class        (m_deq_class),
      .m_deq_cell         (m_deq_cell),
      .m_deq_sop          (m_deq_sop),
      .m_deq_eop          (m_deq_eop),
      .deq_copies         (deq_copies),
      .deq_charge         (deq_charge),
      .deq_group          (deq_group),
      .err_credit_overflow(err_credit_overflow)
  );

  // ---------------------------------------------------------------------------
  // Link memory
  // ---------------------------------------------------------------------------
  // The links are a free table held constant, which is what a walk sees in
  // the block: the links of a whole packet are written before its
  // descriptor is appended and stay until its cells are released. A read
  // returns one cycle after its address.
  reg [NUM_BANKS*CELL_W-1:0] read_value_reg;
  reg [NUM_CELLS*CELL_W-1:0] link_table_d1;

  always @(posedge clk) begin
    integer bank;
    reg [CELL_W-1:0] address;
    link_table_d1 <= link_table;
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      address = lnk_rd_addr[bank*CELL_W+:CELL_W];
      if (lnk_rd_en[bank])
        read_value_reg[bank*CELL_W+:CELL_W] <= link_table[address*CELL_W+:CELL_W];
    end
  end

  assign lnk_rd_data = read_value_reg;

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // One reset, from the first cycle. Every register without a reset value is
  // free in the first cycle, so a later reset starts from a state that this
  // one can also start from. Descriptor fields are free in every cycle
  // within the ranges that admission gives them.
  reg started = 1'b0;
  reg rst_n_d1 = 1'b0;

  always @(posedge clk) begin
    started  <= 1'b1;
    rst_n_d1 <= rst_n;
  end

  always @(*) begin
    integer i;
    if (!started) assume (!rst_n);
    if (rst_n_d1) assume (rst_n);
    if (started) assume (link_table == link_table_d1);

    for (i = 0; i < L; i = i + 1) begin
      assume (rm_length[i*LEN_W+:LEN_W] != 0 && rm_length[i*LEN_W+:LEN_W] <= MAX_PKT_CELLS);
      assume (rm_copies[i*COPY_W+:COPY_W] != 0 && rm_copies[i*COPY_W+:COPY_W] <= NUM_PORTS);
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================
  // The induction step starts from any state, so the port engines, the
  // arbiters and the walk checker are tied together here. These name
  // internal registers and stay in the harness.
  localparam SLOTS = 3;
  localparam POSITIONS = SLOTS * MAX_PKT_CELLS;
  localparam ENTRY_W = CELL_W + LEN_W + COPY_W + 1 + GROUP_W + CLASS_W;
  localparam FIELD_W = COPY_W + 1 + GROUP_W + CLASS_W;
  localparam READY_W = CELL_W + 2 + FIELD_W;
  localparam CELL_SLOTS = 4;

  wire live = started && dut.u_walk_checker.live;

  // The checker starts with the links of the memory. A cell whose link is
  // never read must still be followed by its table entry, so this narrows
  // no walk.
  always @(*) begin
    integer pointer;
    if (!started)
      for (pointer = 0; pointer < NUM_CELLS; pointer = pointer + 1)
      assume (dut.u_walk_checker.link_seen[pointer] == link_table[pointer*CELL_W+:CELL_W]);
  end

  reg seen_ok;
  reg reads_ok;

  always @(*) begin
    integer pointer;
    integer bank;
    seen_ok  = 1'b1;
    reads_ok = 1'b1;
    for (pointer = 0; pointer < NUM_CELLS; pointer = pointer + 1)
    if (dut.u_walk_checker.link_seen[pointer] != link_table[pointer*CELL_W+:CELL_W]) seen_ok = 1'b0;
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1)
    if (dut.u_walk_checker.live && dut.u_walk_checker.read_d1[bank] &&
          read_value_reg[bank*CELL_W+:CELL_W] !=
          link_table[dut.u_walk_checker.read_cell_d1[bank]*CELL_W+:CELL_W])
      reads_ok = 1'b0;
  end

  a_links_seen :
  assert property (@(posedge clk) !started || (seen_ok && reads_ok));

  // ---------------------------------------------------------------------------
  // Removal and dequeue arbiters
  // ---------------------------------------------------------------------------
  wire [L-1:0] removing = dut.u_remove_arb.rm_valid_reg;
  wire [L-1:0] removed = dut.u_walk_checker.removed_d1;
  wire [L-1:0] leaving = dut.u_deq_arb.valid_reg;

  wire arbiters_ok =
      (!removing[0] || dut.u_remove_arb.rm_queue_reg[0] == dut.u_remove_arb.rm_port_reg[0]) &&
      (!removing[1] || dut.u_remove_arb.rm_queue_reg[1] == dut.u_remove_arb.rm_port_reg[1]) &&
      (!removed[0] || dut.u_walk_checker.removed_queue_d1[0] < NUM_QUEUES) &&
      (!removed[1] || dut.u_walk_checker.removed_queue_d1[1] < NUM_QUEUES) &&
      (!(&removing) || dut.u_remove_arb.rm_port_reg[0] != dut.u_remove_arb.rm_port_reg[1]) &&
      (!(&removed) ||
       dut.u_walk_checker.removed_queue_d1[0] != dut.u_walk_checker.removed_queue_d1[1]) &&
      dut.u_remove_arb.desc_valid_reg == dut.u_walk_checker.arrival &&
      dut.u_remove_arb.desc_lane_reg[0] == dut.u_walk_checker.arrival_lane[1] &&
      dut.u_remove_arb.desc_lane_reg[1] == dut.u_walk_checker.arrival_lane[3] &&
      (!leaving[1] || leaving[0]) &&
      (!(&leaving) || dut.u_deq_arb.port_reg[0] != dut.u_deq_arb.port_reg[1]);

  a_arbiters :
  assert property (@(posedge clk) !live || arbiters_ok);

  // ---------------------------------------------------------------------------
  // Port engines against the checker's packets
  // ---------------------------------------------------------------------------
  // The checker's packets of a port, from the cell it expects next, are
  // unrolled into positions. The cell on the dequeue lane is position 0,
  // the ready cells follow, then the walk, then the prefetched descriptor.
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire [1:0] packets = dut.u_walk_checker.packets[port];
      wire [LEN_W-1:0] sent = dut.u_walk_checker.sent[port];
      wire [CELL_W-1:0] next_cell = dut.u_walk_checker.next_cell[port];

      wire next_valid = dut.g_port[port].u_port.next_valid_reg;
      wire [CELL_W-1:0] next_first = dut.g_port[port].u_port.next_cell_reg;
      wire [LEN_W-1:0] next_length = dut.g_port[port].u_port.next_length_reg;
      wire [FIELD_W-1:0] next_fields = {
        dut.g_port[port].u_port.next_copies_reg,
        dut.g_port[port].u_port.next_charge_reg,
        dut.g_port[port].u_port.next_group_reg,
        dut.g_port[port].u_port.next_class_reg
      };
      wire walk_valid = dut.g_port[port].u_port.walk_valid_reg;
      wire [CELL_W-1:0] walk_cell = dut.g_port[port].u_port.walk_cell_reg;
      wire [LEN_W-1:0] walk_left = dut.g_port[port].u_port.walk_left_reg;
      wire walk_sop = dut.g_port[port].u_port.walk_sop_reg;
      wire [FIELD_W-1:0] walk_fields = {
        dut.g_port[port].u_port.walk_copies_reg,
        dut.g_port[port].u_port.walk_charge_reg,
        dut.g_port[port].u_port.walk_group_reg,
        dut.g_port[port].u_port.walk_class_reg
      };
      wire issued = dut.g_port[port].u_port.link_issued_reg;
      wire returned = dut.g_port[port].u_port.link_return_reg;
      wire [2:0] fill = dut.g_port[port].u_port.fill_reg;
      wire [1:0] resident = dut.g_port[port].u_port.packets_reg;
      wire picking = dut.g_port[port].u_port.u_sched.pick_valid_reg;
      wire [CLASS_W-1:0] pick_class = dut.g_port[port].u_port.u_sched.pick_class_reg;
      wire settled = dut.g_port[port].u_port.u_sched.settle_reg == 0;
      wire [1:0] walk_bank = walk_cell[1:0];

      reg [CELL_W-1:0] queued_cell[POSITIONS];
      reg queued_sop[POSITIONS];
      reg queued_eop[POSITIONS];
      reg [LEN_W-1:0] queued_left[POSITIONS];
      reg [1:0] queued_slot[POSITIONS];
      reg [FIELD_W-1:0] queued_fields[POSITIONS];
      reg [READY_W-1:0] queued_entry[POSITIONS];
      reg [3:0] queued_count;
      reg [CELL_W-1:0] slot_first[SLOTS];
      reg [LEN_W-1:0] slot_length[SLOTS];
      reg [FIELD_W-1:0] slot_fields[SLOTS];
      reg model_ok;
      reg lane_ok;
      reg entries_ok;
      reg walk_ok;
      reg link_ok;
      reg leaves_last;
      reg shown;
      reg [3:0] offset;
      reg [3:0] walk_at;
      reg [1:0] in_flight;
      reg class_ok;

      always @(*) begin
        integer slot;
        integer index;
        integer k;
        integer lane;
        integer entry;
        reg [ENTRY_W-1:0] packet;
        reg [CELL_W-1:0] cursor;
        reg [CELL_W-1:0] walked;
        reg [FIELD_W-1:0] fields;

        // Positions of the checker's packets
        for (index = 0; index < POSITIONS; index = index + 1) begin
          queued_cell[index]   = 0;
          queued_sop[index]    = 0;
          queued_eop[index]    = 0;
          queued_left[index]   = 0;
          queued_slot[index]   = 0;
          queued_fields[index] = 0;
          queued_entry[index]  = 0;
        end
        model_ok = packets <= SLOTS;
        k        = 0;
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          packet            = dut.u_walk_checker.packet[port*SLOTS+slot];
          slot_first[slot]  = packet[ENTRY_W-1-:CELL_W];
          slot_length[slot] = packet[ENTRY_W-1-CELL_W-:LEN_W];
          slot_fields[slot] = packet[0+:FIELD_W];
          cursor            = slot_first[slot];
          walked            = slot_first[slot];
          if (slot < packets) begin
            if (slot_length[slot] == 0 || slot_length[slot] > MAX_PKT_CELLS) model_ok = 1'b0;
            if (slot == 0 && sent >= slot_length[slot]) model_ok = 1'b0;
            for (index = 0; index < MAX_PKT_CELLS; index = index + 1) begin
              if (slot == 0 && index == sent && index != 0 && walked != next_cell) model_ok = 1'b0;
              if (index < slot_length[slot] && (slot != 0 || index >= sent)) begin
                queued_cell[k] = (slot == 0 && index == sent && index != 0) ? next_cell : cursor;
                queued_sop[k] = index == 0;
                queued_eop[k] = index + 1 == slot_length[slot];
                queued_left[k] = slot_length[slot] - index;
                queued_slot[k] = slot;
                queued_fields[k] = slot_fields[slot];
                fields = slot_fields[slot];
                queued_entry[k] = {
                  queued_cell[k],
                  queued_sop[k],
                  queued_eop[k],
                  fields[0+:CLASS_W],
                  fields[FIELD_W-1-:COPY_W],
                  fields[CLASS_W+GROUP_W],
                  fields[CLASS_W+:GROUP_W]
                };
                cursor = link_table[queued_cell[k]*CELL_W+:CELL_W];
                k = k + 1;
              end
              walked = link_table[walked*CELL_W+:CELL_W];
            end
          end
        end
        queued_count = k;
        if (packets == 0 && sent != 0) model_ok = 1'b0;

        // The cell on a dequeue lane is position 0
        shown       = 1'b0;
        leaves_last = 1'b0;
        lane_ok     = 1'b1;
        for (lane = 0; lane < L; lane = lane + 1)
        if (leaving[lane] && dut.u_deq_arb.port_reg[lane] == port) begin
          shown = 1'b1;
          leaves_last = queued_eop[0];
          lane_ok = queued_count != 0 && dut.u_deq_arb.field_reg[lane] == queued_entry[0];
        end
        offset = shown;

        // Ready cells
        entries_ok = fill <= CELL_SLOTS;
        for (entry = 0; entry < CELL_SLOTS; entry = entry + 1)
        if (entry < fill) begin
          if (offset + entry >= queued_count ||
              dut.g_port[port].u_port.entry_reg[entry] != queued_entry[offset+entry])
            entries_ok = 1'b0;
        end

        // Walk and prefetched descriptor
        walk_at = offset + fill;
        if (walk_valid) begin
          walk_ok = walk_at < queued_count && walk_cell == queued_cell[walk_at] &&
                    walk_sop == queued_sop[walk_at] && walk_left == queued_left[walk_at] &&
                    walk_fields == queued_fields[walk_at];
          slot = queued_slot[walk_at];
          if (next_valid)
            walk_ok = walk_ok && slot + 2 == packets && next_first == slot_first[slot+1] &&
                      next_length == slot_length[slot+1] && next_fields == slot_fields[slot+1] &&
                      queued_count == walk_at + walk_left + next_length;
          else walk_ok = walk_ok && slot + 1 == packets && queued_count == walk_at + walk_left;
        end else begin
          walk_ok = !next_valid && queued_count == walk_at;
        end

        // Link reads in flight belong to the walk
        link_ok = !(issued && returned) &&
                  (!(issued || returned) || (walk_valid && walk_left > 1 && fill < CELL_SLOTS));
        if (issued)
          link_ok = link_ok && lnk_rd_en[walk_bank] &&
                    lnk_rd_addr[walk_bank*CELL_W+:CELL_W] == walk_cell;
        if (returned)
          link_ok = link_ok && read_value_reg[walk_bank*CELL_W+:CELL_W] ==
                               link_table[walk_cell*CELL_W+:CELL_W];

        // Packets held, picked, removed or arriving. The class of a removal
        // is still the scheduler's pick when its descriptor arrives.
        in_flight = {1'b0, removing[0] && dut.u_remove_arb.rm_port_reg[0] == port} +
                    {1'b0, removing[1] && dut.u_remove_arb.rm_port_reg[1] == port} +
                    {1'b0, dut.u_remove_arb.desc_valid_reg[port]};
        class_ok = pick_class < NUM_CLASSES;
        for (lane = 0; lane < L; lane = lane + 1) begin
          if (removing[lane] && dut.u_remove_arb.rm_port_reg[lane] == port &&
              dut.u_remove_arb.rm_queue_reg[lane] != port * NUM_CLASSES + pick_class)
            class_ok = 1'b0;
          if (dut.u_walk_checker.arrival_lane[port*L+lane] &&
              dut.u_walk_checker.removed_queue_d1[lane] != port * NUM_CLASSES + pick_class)
            class_ok = 1'b0;
        end
      end

      wire room_ok = class_ok && resident + {1'b0, leaves_last} == packets &&
                     {1'b0, resident} + in_flight + picking <= 3'd2 &&
                     (in_flight == 0 || (!picking && !settled)) && in_flight <= 1;

      a_port_model :
      assert property (@(posedge clk) !live || model_ok);

      a_port_lane :
      assert property (@(posedge clk) !live || lane_ok);

      a_port_ready :
      assert property (@(posedge clk) !live || entries_ok);

      a_port_walk :
      assert property (@(posedge clk) !live || walk_ok);

      a_port_link :
      assert property (@(posedge clk) !live || link_ok);

      a_port_room :
      assert property (@(posedge clk) !live || room_ok);
    end
  endgenerate


  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_both_lanes :
  cover property (@(posedge clk) live && (&leaving));

  c_long_packet :
  cover property (@(posedge clk) live && m_deq_valid[0] && m_deq_eop[0] && m_deq_port[0] == 1'b0 &&
                  g_port[0].sent == 2);

  c_prefetch :
  cover property (@(posedge clk) live && dut.g_port[0].u_port.load_next);

  c_same_cell :
  cover property (@(posedge clk)
      live && (&leaving) && m_deq_cell[0+:CELL_W] == m_deq_cell[CELL_W+:CELL_W]);

endmodule
