// =============================================================================
// ick_multicast_refcount.v : cell reference counts and the release stream
// =============================================================================
`include "ick_defs.vh"

module ick_multicast_refcount #(
    `include "ick_params.vh"
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_done,

    // Dequeued cells
    input wire [        `ICK_LANES-1:0] deq_valid,
    input wire [ `ICK_LANES*PORT_W-1:0] deq_port,
    input wire [`ICK_LANES*CLASS_W-1:0] deq_class,
    input wire [ `ICK_LANES*CELL_W-1:0] deq_cell,
    input wire [        `ICK_LANES-1:0] deq_eop,
    input wire [ `ICK_LANES*COPY_W-1:0] deq_copies,
    input wire [        `ICK_LANES-1:0] deq_charge,
    input wire [`ICK_LANES*GROUP_W-1:0] deq_group,

    // Release stream
    output wire [        `ICK_LANES-1:0] rel_valid,
    output wire [`ICK_LANES*QUEUE_W-1:0] rel_queue,
    output wire [ `ICK_LANES*CELL_W-1:0] rel_cell,
    output wire [        `ICK_LANES-1:0] rel_last,
    output wire [        `ICK_LANES-1:0] rel_eop,
    output wire [        `ICK_LANES-1:0] rel_charge,
    output wire [`ICK_LANES*GROUP_W-1:0] rel_group
);

  localparam L = `ICK_LANES;
  localparam BANK_DEPTH = NUM_CELLS / NUM_BANKS;
  localparam ADDR_W = CELL_W - BANK_W;
  localparam [ADDR_W-1:0] LAST_ADDR = {ADDR_W{1'b1}};
  localparam [QUEUE_W-1:0] CLASSES = NUM_CLASSES;
  localparam [COPY_W-1:0] ONE_COPY = 1;
  localparam [COPY_W-1:0] TWO_COPIES = 2;

  // ---------------------------------------------------------------------------
  // Initialization sweep, every bank in parallel
  // ---------------------------------------------------------------------------
  reg [ADDR_W-1:0] init_addr_reg;
  reg              init_busy_reg;
  reg              init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_addr_reg <= {ADDR_W{1'b0}};
      init_busy_reg <= 1'b1;
      init_done_reg <= 1'b0;
    end else if (init_busy_reg) begin
      init_addr_reg <= init_addr_reg + 1'b1;
      if (init_addr_reg == LAST_ADDR) begin
        init_busy_reg <= 1'b0;
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  // ---------------------------------------------------------------------------
  // Stage 0: classify the dequeues and read the counts
  // ---------------------------------------------------------------------------
  wire [      L-1:0] live;
  wire [      L-1:0] multi;
  wire [      L-1:0] owner;
  wire [      L-1:0] forward;
  wire [ CELL_W-1:0] cell_ptr         [0:L-1];
  wire [ BANK_W-1:0] bank             [0:L-1];
  wire [ ADDR_W-1:0] addr             [0:L-1];
  wire [ COPY_W-1:0] copies           [0:L-1];
  wire [QUEUE_W-1:0] port_ext         [0:L-1];
  wire [QUEUE_W-1:0] class_ext        [0:L-1];
  wire [QUEUE_W-1:0] queue            [0:L-1];
  wire [ COPY_W-1:0] departures       [0:L-1];
  wire [ COPY_W-1:0] target           [0:L-1];

  reg  [      L-1:0] s1_valid_reg;
  reg  [      L-1:0] s1_multi_reg;
  reg  [      L-1:0] s1_owner_reg;
  reg  [      L-1:0] s1_forward_reg;
  reg  [      L-1:0] s1_eop_reg;
  reg  [      L-1:0] s1_charge_reg;
  reg  [ CELL_W-1:0] s1_cell_reg      [0:L-1];
  reg  [QUEUE_W-1:0] s1_queue_reg     [0:L-1];
  reg  [GROUP_W-1:0] s1_group_reg     [0:L-1];
  reg  [ COPY_W-1:0] s1_departures_reg[0:L-1];
  reg  [ COPY_W-1:0] s1_target_reg    [0:L-1];

  genvar lane;
  generate
    for (lane = 0; lane < L; lane = lane + 1) begin : g_lane
      assign cell_ptr[lane] = deq_cell[lane*CELL_W+:CELL_W];
      assign bank[lane] = cell_ptr[lane][BANK_W-1:0];
      assign addr[lane] = cell_ptr[lane][CELL_W-1:BANK_W];
      assign copies[lane] = deq_copies[lane*COPY_W+:COPY_W];
      assign port_ext[lane] = {{(QUEUE_W - PORT_W) {1'b0}}, deq_port[lane*PORT_W+:PORT_W]};
      assign class_ext[lane] = {{(QUEUE_W - CLASS_W) {1'b0}}, deq_class[lane*CLASS_W+:CLASS_W]};
      assign queue[lane] = port_ext[lane] * CLASSES + class_ext[lane];
      assign live[lane] = deq_valid[lane] & init_done_reg;
      assign multi[lane] = live[lane] & (|copies[lane][COPY_W-1:1]);
      assign forward[lane] = owner[lane] &
          ((s1_owner_reg[0] & (s1_cell_reg[0] == cell_ptr[lane])) |
           (s1_owner_reg[1] & (s1_cell_reg[1] == cell_ptr[lane])));
      assign target[lane] = copies[lane] - departures[lane];
    end
  endgenerate

  // When both lanes carry copies of one cell, lane 0 updates the count for
  // both and lane 1 only releases its copy.
  wire paired = multi[0] & multi[1] & (cell_ptr[0] == cell_ptr[1]);

  assign owner[0] = multi[0];
  assign owner[1] = multi[1] & ~paired;
  assign departures[0] = paired ? TWO_COPIES : ONE_COPY;
  assign departures[1] = ONE_COPY;

  // ---------------------------------------------------------------------------
  // Count banks
  // ---------------------------------------------------------------------------
  reg     [NUM_BANKS-1:0] rd_en;
  reg     [   ADDR_W-1:0] rd_addr    [0:NUM_BANKS-1];
  wire    [   COPY_W-1:0] rd_data    [0:NUM_BANKS-1];
  reg     [NUM_BANKS-1:0] wr_en;
  reg     [   ADDR_W-1:0] wr_addr    [0:NUM_BANKS-1];
  reg     [   COPY_W-1:0] wr_data    [0:NUM_BANKS-1];
  reg     [   COPY_W-1:0] written_reg[0:NUM_BANKS-1];

  wire    [   BANK_W-1:0] s1_bank    [        0:L-1];
  wire    [   ADDR_W-1:0] s1_addr    [        0:L-1];
  wire    [   COPY_W-1:0] old_count  [        0:L-1];
  wire    [   COPY_W-1:0] new_count  [        0:L-1];
  wire    [        L-1:0] last_copy;

  integer                 b;
  always @(*) begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      rd_en[b] = (owner[0] & (bank[0] == b[BANK_W-1:0])) | (owner[1] & (bank[1] == b[BANK_W-1:0]));
      rd_addr[b] = (owner[0] & (bank[0] == b[BANK_W-1:0])) ? addr[0] : addr[1];
    end
  end

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < NUM_BANKS; bank_index = bank_index + 1) begin : g_bank
      ick_ram_1r1w #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(COPY_W)
      ) u_count_ram (
          .clk    (clk),
          .wr_en  (wr_en[bank_index]),
          .wr_addr(wr_addr[bank_index]),
          .wr_data(wr_data[bank_index]),
          .rd_en  (rd_en[bank_index]),
          .rd_addr(rd_addr[bank_index]),
          .rd_data(rd_data[bank_index])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 1: add the departures and compare with the copy count
  // ---------------------------------------------------------------------------
  generate
    for (lane = 0; lane < L; lane = lane + 1) begin : g_update
      assign s1_bank[lane] = s1_cell_reg[lane][BANK_W-1:0];
      assign s1_addr[lane] = s1_cell_reg[lane][CELL_W-1:BANK_W];
      // A count written in the cycle of its read comes from the write register.
      assign old_count[lane] = s1_forward_reg[lane] ? written_reg[s1_bank[lane]] :
          rd_data[s1_bank[lane]];
      assign last_copy[lane] = (old_count[lane] == s1_target_reg[lane]);
      assign new_count[lane] = last_copy[lane] ? {COPY_W{1'b0}} :
          old_count[lane] + s1_departures_reg[lane];
    end
  endgenerate

  always @(*) begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      if (init_busy_reg) begin
        wr_en[b]   = 1'b1;
        wr_addr[b] = init_addr_reg;
        wr_data[b] = {COPY_W{1'b0}};
      end else if (s1_owner_reg[0] && (s1_bank[0] == b[BANK_W-1:0])) begin
        wr_en[b]   = 1'b1;
        wr_addr[b] = s1_addr[0];
        wr_data[b] = new_count[0];
      end else begin
        wr_en[b]   = s1_owner_reg[1] & (s1_bank[1] == b[BANK_W-1:0]);
        wr_addr[b] = s1_addr[1];
        wr_data[b] = new_count[1];
      end
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < NUM_BANKS; b = b + 1) written_reg[b] <= wr_data[b];
  end

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------
  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg   <= {L{1'b0}};
      s1_multi_reg   <= {L{1'b0}};
      s1_owner_reg   <= {L{1'b0}};
      s1_forward_reg <= {L{1'b0}};
    end else begin
      s1_valid_reg   <= live;
      s1_multi_reg   <= multi;
      s1_owner_reg   <= owner;
      s1_forward_reg <= forward;
    end
  end

  always @(posedge clk) begin
    s1_eop_reg    <= deq_eop;
    s1_charge_reg <= deq_charge;
    for (i = 0; i < L; i = i + 1) begin
      s1_cell_reg[i]       <= cell_ptr[i];
      s1_queue_reg[i]      <= queue[i];
      s1_group_reg[i]      <= deq_group[i*GROUP_W+:GROUP_W];
      s1_departures_reg[i] <= departures[i];
      s1_target_reg[i]     <= target[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: registered release stream
  // ---------------------------------------------------------------------------
  reg  [        L-1:0] rel_valid_reg;
  reg  [        L-1:0] rel_last_reg;
  reg  [        L-1:0] rel_eop_reg;
  reg  [        L-1:0] rel_charge_reg;
  reg  [L*QUEUE_W-1:0] rel_queue_reg;
  reg  [ L*CELL_W-1:0] rel_cell_reg;
  reg  [L*GROUP_W-1:0] rel_group_reg;

  wire [        L-1:0] s1_unicast = s1_valid_reg & ~s1_multi_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rel_valid_reg <= {L{1'b0}};
      rel_last_reg  <= {L{1'b0}};
    end else begin
      rel_valid_reg <= s1_valid_reg;
      rel_last_reg  <= s1_unicast | (s1_owner_reg & last_copy);
    end
  end

  always @(posedge clk) begin
    rel_eop_reg    <= s1_eop_reg;
    rel_charge_reg <= s1_charge_reg;
    for (i = 0; i < L; i = i + 1) begin
      rel_queue_reg[i*QUEUE_W+:QUEUE_W] <= s1_queue_reg[i];
      rel_cell_reg[i*CELL_W+:CELL_W]    <= s1_cell_reg[i];
      rel_group_reg[i*GROUP_W+:GROUP_W] <= s1_group_reg[i];
    end
  end

  assign rel_valid  = rel_valid_reg;
  assign rel_last   = rel_last_reg;
  assign rel_eop    = rel_eop_reg;
  assign rel_charge = rel_charge_reg;
  assign rel_queue  = rel_queue_reg;
  assign rel_cell   = rel_cell_reg;
  assign rel_group  = rel_group_reg;

endmodule
