// =============================================================================
// ick_grant_engine.v : per-lane record buffer and cell grant stream
// =============================================================================
`include "ick_defs.vh"

module ick_grant_engine #(
    `include "ick_params.vh"
) (
    input wire clk,
    input wire rst_n,

    // Admitted records
    input  wire                       rec_valid,
    input  wire [          TAG_W-1:0] rec_tag,
    input  wire [          LEN_W-1:0] rec_length,
    input  wire [      NUM_PORTS-1:0] rec_dest,
    input  wire [        CLASS_W-1:0] rec_class,
    input  wire [NUM_PORTS*SEQ_W-1:0] rec_seq,
    input  wire                       rec_charge,
    input  wire [        GROUP_W-1:0] rec_group,
    input  wire [         COPY_W-1:0] rec_copies,
    output wire                       rec_credit,

    // Pointer allocation
    output wire                 alloc_want,
    output wire                 alloc_live,
    output wire [NUM_BANKS-1:0] alloc_pending_bank,
    output wire [NUM_BANKS-1:0] alloc_granted_bank,
    input  wire                 alloc_grant,
    input  wire [   CELL_W-1:0] alloc_cell,
    output wire                 grant_taken,

    // Grant stream
    output wire              m_grant_valid,
    input  wire              m_grant_ready,
    output wire [ TAG_W-1:0] m_grant_tag,
    output wire [CELL_W-1:0] m_grant_cell,
    output wire              m_grant_first,
    output wire              m_grant_last,

    // Cell link write
    output wire              lnk_wr_valid,
    output wire [CELL_W-1:0] lnk_wr_addr,
    output wire [CELL_W-1:0] lnk_wr_data,

    // Completed packet
    output wire                       cmp_valid,
    input  wire                       cmp_ready,
    output wire [         CELL_W-1:0] cmp_first_cell,
    output wire [          LEN_W-1:0] cmp_length,
    output wire [      NUM_PORTS-1:0] cmp_dest,
    output wire [        CLASS_W-1:0] cmp_class,
    output wire [NUM_PORTS*SEQ_W-1:0] cmp_seq,
    output wire                       cmp_charge,
    output wire [        GROUP_W-1:0] cmp_group,
    output wire [         COPY_W-1:0] cmp_copies
);

  // ---------------------------------------------------------------------------
  // Record layout
  // ---------------------------------------------------------------------------
  localparam COPIES_LSB = 0;
  localparam GROUP_LSB = COPIES_LSB + COPY_W;
  localparam CHARGE_LSB = GROUP_LSB + GROUP_W;
  localparam SEQ_LSB = CHARGE_LSB + 1;
  localparam CLASS_LSB = SEQ_LSB + NUM_PORTS * SEQ_W;
  localparam DEST_LSB = CLASS_LSB + CLASS_W;
  localparam LENGTH_LSB = DEST_LSB + NUM_PORTS;
  localparam PAYLOAD_W = LENGTH_LSB + LEN_W;
  localparam HEAD_W = TAG_W + LEN_W + 1;
  localparam FIELDS_W = PAYLOAD_W - NUM_PORTS * SEQ_W;
  localparam CMP_W = PAYLOAD_W + CELL_W;

  localparam REC_DEPTH = 16;
  localparam REC_PTR_W = 4;
  localparam CMP_DEPTH = 3;
  localparam CMP_COUNT_W = 2;

  // ---------------------------------------------------------------------------
  // Record FIFO
  // ---------------------------------------------------------------------------
  // The tag and length are needed to start a packet and sit in flops. The rest
  // of the record is only needed at completion and sits in two RAMs. The head is
  // read on every cycle that the lane could start it, which keeps the read off
  // the allocation path. A packet's last cell is taken before the lane can
  // read again, so the read data is still that packet's at completion.
  //
  // A record that arrives at an empty buffer is started in its arrival cycle,
  // so its first grant is not held back by the buffer write. Its RAM row is
  // written in that same cycle and cannot be read yet, so the rest of the
  // record is caught in a forwarding register instead.
  reg [HEAD_W-1:0] head_mem[0:REC_DEPTH-1];
  reg [REC_PTR_W-1:0] rec_wr_ptr_reg;
  reg [REC_PTR_W-1:0] rec_rd_ptr_reg;
  reg [REC_PTR_W:0] rec_count_reg;
  reg [REC_PTR_W:0] rec_count_next;
  reg rec_credit_reg;

  reg forward_valid_reg;
  reg [PAYLOAD_W-1:0] forward_payload_reg;

  wire [FIELDS_W-1:0] fields;
  wire [PAYLOAD_W-1:0] ram_payload;
  wire [PAYLOAD_W-1:0] payload;
  wire [PAYLOAD_W-1:0] rec_payload;
  wire buffered = (rec_count_reg != {(REC_PTR_W + 1) {1'b0}});
  wire [HEAD_W-1:0] rec_head = {rec_tag, rec_length, rec_length == 1};
  wire [HEAD_W-1:0] head = buffered ? head_mem[rec_rd_ptr_reg] : rec_head;
  wire head_single = head[0];
  wire [LEN_W-1:0] head_length = head[1+:LEN_W];
  wire head_valid = buffered || rec_valid;

  // ---------------------------------------------------------------------------
  // Packet being granted
  // ---------------------------------------------------------------------------
  reg [LEN_W-1:0] remaining_reg;
  reg [LEN_W-1:0] remaining_next;
  reg first_due_reg;
  reg last_due_reg;
  reg [TAG_W-1:0] info_tag_reg;
  reg [CELL_W-1:0] info_first_cell_reg;

  // ---------------------------------------------------------------------------
  // Grant register, pending link and link write
  // ---------------------------------------------------------------------------
  reg grant_valid_reg;
  reg grant_valid_next;
  reg [CELL_W-1:0] grant_cell_reg;
  reg grant_first_reg;
  reg grant_last_reg;
  reg pending_valid_reg;
  reg [CELL_W-1:0] pending_cell_reg;
  reg lnk_valid_reg;
  reg [CELL_W-1:0] lnk_addr_reg;
  reg [CELL_W-1:0] lnk_data_reg;

  // ---------------------------------------------------------------------------
  // Completion FIFO, entry 0 drives the outputs
  // ---------------------------------------------------------------------------
  reg [CMP_W-1:0] cmp_entry_reg[0:CMP_DEPTH-1];
  reg [CMP_W-1:0] cmp_entry_next[0:CMP_DEPTH-1];
  reg [CMP_COUNT_W-1:0] cmp_count_reg;
  reg [CMP_COUNT_W-1:0] cmp_count_next;

  // ---------------------------------------------------------------------------
  // Next pick
  // ---------------------------------------------------------------------------
  wire next_first = first_due_reg;
  wire next_last = first_due_reg ? head_single : last_due_reg;
  wire second_last = first_due_reg ? (head_length == 2) : (remaining_reg == 2);
  wire has_cell = !next_first || head_valid;
  wire taken = grant_valid_reg && m_grant_ready;
  wire cmp_pop = (cmp_count_reg != 0) && cmp_ready;
  wire cmp_push = taken && grant_last_reg;

  // A last cell is picked only when the completion FIFO can hold its record
  // together with the one owed by a last cell already in the grant register.
  // The third entry lets this test ignore cmp_ready and still leave no gap
  // between one-cell packets.
  wire [CMP_COUNT_W-1:0] cmp_owed = cmp_count_reg +
                                    {{(CMP_COUNT_W - 1) {1'b0}}, grant_valid_reg && grant_last_reg};
  wire cmp_room = !next_last || (cmp_owed < CMP_DEPTH);
  wire start = alloc_grant && next_first;
  wire start_slot = next_first && (!grant_valid_reg || m_grant_ready);
  wire payload_read = start_slot && buffered;
  wire payload_forward = start_slot && !buffered && rec_valid;

  // The allocator adds the grant register state to this request itself
  assign alloc_want  = has_cell && cmp_room;
  assign alloc_live  = !next_last;
  assign grant_taken = taken;

  // Banks of the link writes this lane can still issue: the pending cell is
  // written when the grant register is taken, and a granted cell that is not
  // the last of its packet is written after that.
  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_link_bank
      assign alloc_pending_bank[bank] = pending_valid_reg && (pending_cell_reg[BANK_W-1:0] == bank);
      assign alloc_granted_bank[bank] =
          grant_valid_reg && !grant_last_reg && (grant_cell_reg[BANK_W-1:0] == bank);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Next-state logic
  // ---------------------------------------------------------------------------
  always @(*) begin
    rec_count_next = rec_count_reg;
    if (rec_valid && !start) rec_count_next = rec_count_reg + 1'b1;
    if (!rec_valid && start) rec_count_next = rec_count_reg - 1'b1;

    remaining_next = remaining_reg;
    if (alloc_grant) begin
      if (next_first) remaining_next = head_length - 1'b1;
      else remaining_next = remaining_reg - 1'b1;
    end

    grant_valid_next = grant_valid_reg && !m_grant_ready;
    if (alloc_grant) grant_valid_next = 1'b1;
  end

  wire [CMP_COUNT_W-1:0] cmp_slot = cmp_count_reg - {{(CMP_COUNT_W - 1) {1'b0}}, cmp_pop};

  integer slot;
  always @(*) begin
    for (slot = 0; slot < CMP_DEPTH; slot = slot + 1) begin
      if (cmp_pop && (slot < CMP_DEPTH - 1)) cmp_entry_next[slot] = cmp_entry_reg[slot+1];
      else cmp_entry_next[slot] = cmp_entry_reg[slot];
      if (cmp_push && (slot[CMP_COUNT_W-1:0] == cmp_slot)) begin
        cmp_entry_next[slot] = {info_first_cell_reg, payload};
      end
    end
    cmp_count_next = cmp_count_reg - {{(CMP_COUNT_W - 1) {1'b0}}, cmp_pop} +
                     {{(CMP_COUNT_W - 1) {1'b0}}, cmp_push};
  end

  ick_ram_1r1w #(
      .DEPTH(REC_DEPTH),
      .WIDTH(NUM_PORTS * SEQ_W)
  ) u_seq (
      .clk    (clk),
      .wr_en  (rec_valid),
      .wr_addr(rec_wr_ptr_reg),
      .wr_data(rec_seq),
      .rd_en  (payload_read),
      .rd_addr(rec_rd_ptr_reg),
      .rd_data(ram_payload[SEQ_LSB+:NUM_PORTS*SEQ_W])
  );

  ick_ram_1r1w #(
      .DEPTH(REC_DEPTH),
      .WIDTH(FIELDS_W)
  ) u_fields (
      .clk    (clk),
      .wr_en  (rec_valid),
      .wr_addr(rec_wr_ptr_reg),
      .wr_data({rec_length, rec_dest, rec_class, rec_charge, rec_group, rec_copies}),
      .rd_en  (payload_read),
      .rd_addr(rec_rd_ptr_reg),
      .rd_data(fields)
  );

  assign ram_payload[CLASS_LSB+:PAYLOAD_W-CLASS_LSB] = fields[FIELDS_W-1:SEQ_LSB];
  assign ram_payload[0+:SEQ_LSB] = fields[0+:SEQ_LSB];

  assign rec_payload = {
    rec_length, rec_dest, rec_class, rec_seq, rec_charge, rec_group, rec_copies
  };
  assign payload = forward_valid_reg ? forward_payload_reg : ram_payload;

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_wr_ptr_reg    <= {REC_PTR_W{1'b0}};
      rec_rd_ptr_reg    <= {REC_PTR_W{1'b0}};
      rec_count_reg     <= {(REC_PTR_W + 1) {1'b0}};
      rec_credit_reg    <= 1'b0;
      remaining_reg     <= {LEN_W{1'b0}};
      first_due_reg     <= 1'b1;
      last_due_reg      <= 1'b0;
      grant_valid_reg   <= 1'b0;
      pending_valid_reg <= 1'b0;
      lnk_valid_reg     <= 1'b0;
      cmp_count_reg     <= {CMP_COUNT_W{1'b0}};
      forward_valid_reg <= 1'b0;
    end else begin
      rec_wr_ptr_reg <= rec_wr_ptr_reg + {{(REC_PTR_W - 1) {1'b0}}, rec_valid};
      rec_rd_ptr_reg <= rec_rd_ptr_reg + {{(REC_PTR_W - 1) {1'b0}}, start};
      rec_count_reg  <= rec_count_next;
      rec_credit_reg <= start;
      remaining_reg  <= remaining_next;
      if (alloc_grant) begin
        first_due_reg <= next_last;
        last_due_reg  <= second_last;
      end
      grant_valid_reg <= grant_valid_next;
      if (taken) pending_valid_reg <= !grant_last_reg;
      lnk_valid_reg <= taken && !grant_first_reg;
      cmp_count_reg <= cmp_count_next;
      if (payload_forward) forward_valid_reg <= 1'b1;
      else if (payload_read) forward_valid_reg <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Data registers
  // ---------------------------------------------------------------------------
  integer entry;
  always @(posedge clk) begin
    if (rec_valid) head_mem[rec_wr_ptr_reg] <= rec_head;
    if (payload_forward) forward_payload_reg <= rec_payload;
    if (start) begin
      info_tag_reg        <= head[1+LEN_W+:TAG_W];
      info_first_cell_reg <= alloc_cell;
    end
    if (alloc_grant) begin
      grant_cell_reg  <= alloc_cell;
      grant_first_reg <= next_first;
      grant_last_reg  <= next_last;
    end
    if (taken) pending_cell_reg <= grant_cell_reg;
    lnk_addr_reg <= pending_cell_reg;
    lnk_data_reg <= grant_cell_reg;
    for (entry = 0; entry < CMP_DEPTH; entry = entry + 1) begin
      cmp_entry_reg[entry] <= cmp_entry_next[entry];
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign rec_credit     = rec_credit_reg;

  assign m_grant_valid  = grant_valid_reg;
  assign m_grant_tag    = info_tag_reg;
  assign m_grant_cell   = grant_cell_reg;
  assign m_grant_first  = grant_first_reg;
  assign m_grant_last   = grant_last_reg;

  assign lnk_wr_valid   = lnk_valid_reg;
  assign lnk_wr_addr    = lnk_addr_reg;
  assign lnk_wr_data    = lnk_data_reg;

  assign cmp_valid      = (cmp_count_reg != {CMP_COUNT_W{1'b0}});
  assign cmp_first_cell = cmp_entry_reg[0][PAYLOAD_W+:CELL_W];
  assign cmp_length     = cmp_entry_reg[0][LENGTH_LSB+:LEN_W];
  assign cmp_dest       = cmp_entry_reg[0][DEST_LSB+:NUM_PORTS];
  assign cmp_class      = cmp_entry_reg[0][CLASS_LSB+:CLASS_W];
  assign cmp_seq        = cmp_entry_reg[0][SEQ_LSB+:NUM_PORTS*SEQ_W];
  assign cmp_charge     = cmp_entry_reg[0][CHARGE_LSB];
  assign cmp_group      = cmp_entry_reg[0][GROUP_LSB+:GROUP_W];
  assign cmp_copies     = cmp_entry_reg[0][COPIES_LSB+:COPY_W];

endmodule
