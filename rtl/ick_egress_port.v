// =============================================================================
// ick_egress_port.v : port engine with credits, prefetch and cell walk
// =============================================================================
`include "ick_defs.vh"

module ick_egress_port #(
    `include "ick_params.vh"
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             s_credit,
    input wire [  NUM_CLASSES*LEVEL_W-1:0] cfg_level,
    input wire [NUM_CLASSES*QUANTUM_W-1:0] cfg_quantum,
    input wire [             CREDIT_W-1:0] cfg_credit_limit,
    input wire [          NUM_CLASSES-1:0] q_ready,

    // Removal request
    output wire               pick_valid,
    output wire [CLASS_W-1:0] pick_class,
    input  wire               pick_grant,
    input  wire               desc_valid,
    input  wire [ CELL_W-1:0] desc_first_cell,
    input  wire [  LEN_W-1:0] desc_length,
    input  wire [ COPY_W-1:0] desc_copies,
    input  wire               desc_charge,
    input  wire [GROUP_W-1:0] desc_group,

    // Link read
    output wire                        link_req,
    output wire [          BANK_W-1:0] link_bank,
    output wire [          CELL_W-1:0] link_cell,
    input  wire                        link_grant,
    input  wire [NUM_BANKS*CELL_W-1:0] link_data,

    // Head cell to the dequeue arbiter
    output wire               head_valid,
    output wire [ CELL_W-1:0] head_cell,
    output wire               head_sop,
    output wire               head_eop,
    output wire [CLASS_W-1:0] head_class,
    output wire [ COPY_W-1:0] head_copies,
    output wire               head_charge,
    output wire [GROUP_W-1:0] head_group,
    input  wire               head_pop,

    output wire credit_overflow
);

  localparam PACKET_SLOTS = 2;
  localparam CELL_SLOTS = 4;
  localparam SLOT_W = $clog2(CELL_SLOTS + 1);
  localparam ENTRY_W = CELL_W + 2 + CLASS_W + COPY_W + 1 + GROUP_W;

  // ===========================================================================
  // Credits
  // ===========================================================================
  // Both outcomes are formed ahead of head_pop, which arrives late from the
  // dequeue arbiter and only selects between them. A pop implies a credit, so
  // the spent count never wraps.
  reg  [CREDIT_W-1:0] credit_reg;
  reg                 credit_overflow_reg;
  wire [  CREDIT_W:0] credit_limit = {1'b0, cfg_credit_limit};
  wire [  CREDIT_W:0] credit_kept = {1'b0, credit_reg} + {{CREDIT_W{1'b0}}, s_credit};
  wire [  CREDIT_W:0] credit_spent = credit_kept - 1'b1;
  wire                kept_saturate = credit_kept > credit_limit;
  wire                spent_saturate = credit_spent > credit_limit;
  wire [CREDIT_W-1:0] kept_next = kept_saturate ? cfg_credit_limit : credit_kept[CREDIT_W-1:0];
  wire [CREDIT_W-1:0] spent_next = spent_saturate ? cfg_credit_limit : credit_spent[CREDIT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg          <= {CREDIT_W{1'b0}};
      credit_overflow_reg <= 1'b0;
    end else begin
      credit_reg          <= head_pop ? spent_next : kept_next;
      credit_overflow_reg <= head_pop ? spent_saturate : kept_saturate;
    end
  end

  assign credit_overflow = credit_overflow_reg;

  // ===========================================================================
  // Scheduler and resident packet count
  // ===========================================================================
  reg  [1:0] packets_reg;
  wire       eop_pop = head_pop && head_eop;
  wire       pick_enable = (packets_reg < PACKET_SLOTS) && (credit_reg != {CREDIT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) packets_reg <= 2'd0;
    else packets_reg <= packets_reg + {1'b0, desc_valid} - {1'b0, eop_pop};
  end

  ick_egress_sched #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_level  (cfg_level),
      .cfg_quantum(cfg_quantum),
      .q_ready    (q_ready),
      .pick_enable(pick_enable),
      .pick_valid (pick_valid),
      .pick_class (pick_class),
      .pick_grant (pick_grant),
      .desc_valid (desc_valid),
      .desc_length(desc_length)
  );

  // ===========================================================================
  // Prefetched descriptor
  // ===========================================================================
  reg                next_valid_reg;
  reg  [ CELL_W-1:0] next_cell_reg;
  reg  [  LEN_W-1:0] next_length_reg;
  reg  [CLASS_W-1:0] next_class_reg;
  reg  [ COPY_W-1:0] next_copies_reg;
  reg                next_charge_reg;
  reg  [GROUP_W-1:0] next_group_reg;

  // ===========================================================================
  // Cell walk
  // ===========================================================================
  reg                walk_valid_reg;
  reg  [ CELL_W-1:0] walk_cell_reg;
  reg  [  LEN_W-1:0] walk_left_reg;
  reg                walk_sop_reg;
  reg  [CLASS_W-1:0] walk_class_reg;
  reg  [ COPY_W-1:0] walk_copies_reg;
  reg                walk_charge_reg;
  reg  [GROUP_W-1:0] walk_group_reg;
  reg                link_issued_reg;
  reg                link_return_reg;

  reg  [ SLOT_W-1:0] fill_reg;
  wire               fifo_room = fill_reg < CELL_SLOTS;
  wire               walk_last = walk_left_reg == {{(LEN_W - 1) {1'b0}}, 1'b1};
  wire               link_idle = !link_issued_reg && !link_return_reg;
  wire [ CELL_W-1:0] link_next = link_data[walk_cell_reg[BANK_W-1:0]*CELL_W+:CELL_W];

  // A cell that is not the last enters the FIFO only with its successor in
  // hand, so no other port can see it released before this link is read.
  wire               push_last = walk_valid_reg && walk_last && link_idle && fifo_room;
  wire               push_linked = link_return_reg;
  wire               push = push_last || push_linked;
  wire               walk_free = !walk_valid_reg || push_last;
  wire               load_next = walk_free && next_valid_reg;
  wire               load_desc = walk_free && !next_valid_reg && desc_valid;

  assign link_req  = walk_valid_reg && !walk_last && link_idle && fifo_room;
  assign link_bank = walk_cell_reg[BANK_W-1:0];
  assign link_cell = walk_cell_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_valid_reg  <= 1'b0;
      walk_valid_reg  <= 1'b0;
      link_issued_reg <= 1'b0;
      link_return_reg <= 1'b0;
    end else begin
      link_issued_reg <= link_req && link_grant;
      link_return_reg <= link_issued_reg;

      if (load_next) next_valid_reg <= desc_valid;
      else if (desc_valid && !load_desc) next_valid_reg <= 1'b1;

      if (load_next || load_desc) walk_valid_reg <= 1'b1;
      else if (push_last) walk_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (desc_valid && !load_desc) begin
      next_cell_reg   <= desc_first_cell;
      next_length_reg <= desc_length;
      next_class_reg  <= pick_class;
      next_copies_reg <= desc_copies;
      next_charge_reg <= desc_charge;
      next_group_reg  <= desc_group;
    end

    if (load_next) begin
      walk_cell_reg   <= next_cell_reg;
      walk_left_reg   <= next_length_reg;
      walk_sop_reg    <= 1'b1;
      walk_class_reg  <= next_class_reg;
      walk_copies_reg <= next_copies_reg;
      walk_charge_reg <= next_charge_reg;
      walk_group_reg  <= next_group_reg;
    end else if (load_desc) begin
      walk_cell_reg   <= desc_first_cell;
      walk_left_reg   <= desc_length;
      walk_sop_reg    <= 1'b1;
      walk_class_reg  <= pick_class;
      walk_copies_reg <= desc_copies;
      walk_charge_reg <= desc_charge;
      walk_group_reg  <= desc_group;
    end else if (push_linked) begin
      walk_cell_reg <= link_next;
      walk_left_reg <= walk_left_reg - 1'b1;
      walk_sop_reg  <= 1'b0;
    end
  end

  // ===========================================================================
  // Ready cells, head in entry 0
  // ===========================================================================
  reg [ENTRY_W-1:0] entry_reg[0:CELL_SLOTS-1];
  wire [ENTRY_W-1:0] push_entry = {
    walk_cell_reg,
    walk_sop_reg,
    push_last,
    walk_class_reg,
    walk_copies_reg,
    walk_charge_reg,
    walk_group_reg
  };

  always @(posedge clk) begin
    if (!rst_n) fill_reg <= {SLOT_W{1'b0}};
    else fill_reg <= fill_reg + {{(SLOT_W - 1) {1'b0}}, push} - {{(SLOT_W - 1) {1'b0}}, head_pop};
  end

  wire [SLOT_W-1:0] fill_less = fill_reg - 1'b1;

  genvar entry;
  generate
    for (entry = 0; entry < CELL_SLOTS; entry = entry + 1) begin : g_entry
      wire [ENTRY_W-1:0] above;

      if (entry < CELL_SLOTS - 1) begin : g_shift
        assign above = entry_reg[entry+1];
      end else begin : g_top
        assign above = push_entry;
      end

      always @(posedge clk) begin
        if (head_pop) begin
          if (push && (fill_less == entry)) entry_reg[entry] <= push_entry;
          else entry_reg[entry] <= above;
        end else if (push && (fill_reg == entry)) begin
          entry_reg[entry] <= push_entry;
        end
      end
    end
  endgenerate

  assign head_valid = (fill_reg != {SLOT_W{1'b0}}) && (credit_reg != {CREDIT_W{1'b0}});
  assign {head_cell, head_sop, head_eop, head_class, head_copies, head_charge, head_group} =
      entry_reg[0];

endmodule
