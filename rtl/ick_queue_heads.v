// =============================================================================
// ick_queue_heads.v : sub-queue pointers, head caches and queue readiness
// =============================================================================
`include "ick_defs.vh"

module ick_queue_heads #(
    `include "ick_params.vh"
) (
    input  wire                                                               clk,
    input  wire                                                               rst_n,
    // Appends, one register after the handshake
    input  wire [                                             `ICK_LANES-1:0] app_en,
    input  wire [                                 `ICK_LANES*(QUEUE_W+2)-1:0] app_subq,
    input  wire [`ICK_LANES*(CELL_W+LEN_W+COPY_W+1+GROUP_W+SEQ_W+DESC_W)-1:0] app_entry,
    output wire [                                      `ICK_LANES*DESC_W-1:0] app_tail,
    // Removals
    output wire [                                             NUM_QUEUES-1:0] q_ready,
    input  wire [                                             `ICK_LANES-1:0] rm_valid,
    input  wire [                                     `ICK_LANES*QUEUE_W-1:0] rm_queue,
    output wire [`ICK_LANES*(CELL_W+LEN_W+COPY_W+1+GROUP_W+SEQ_W+DESC_W)-1:0] rm_entry,
    output wire [                                           `ICK_LANES*2-1:0] rm_select,
    output wire [                                      `ICK_LANES*DESC_W-1:0] rm_desc,
    // Head refills from the pool RAMs
    input  wire [                                             `ICK_LANES-1:0] fill_valid,
    input  wire [                                 `ICK_LANES*(QUEUE_W+2)-1:0] fill_subq,
    input  wire [`ICK_LANES*(CELL_W+LEN_W+COPY_W+1+GROUP_W+SEQ_W+DESC_W)-1:0] fill_entry
);

  localparam L = `ICK_LANES;
  localparam NUM_SUBQ = 4 * NUM_QUEUES;
  localparam SUBQ_W = QUEUE_W + 2;
  localparam ENTRY_W = CELL_W + LEN_W + COPY_W + 1 + GROUP_W + SEQ_W + DESC_W;
  localparam NEXT_LSB = 0;
  localparam SEQ_LSB = DESC_W;

  // ---------------------------------------------------------------------------
  // Sub-queue state
  // ---------------------------------------------------------------------------
  reg     [  NUM_SUBQ-1:0] head_valid_reg;
  reg     [  NUM_SUBQ-1:0] empty_reg;
  reg     [    DESC_W-1:0] tail_reg       [  0:NUM_SUBQ-1];
  reg     [    DESC_W-1:0] head_desc_reg  [  0:NUM_SUBQ-1];
  reg     [   ENTRY_W-1:0] head_entry_reg [  0:NUM_SUBQ-1];

  // ---------------------------------------------------------------------------
  // Queue state
  // ---------------------------------------------------------------------------
  reg     [     SEQ_W-1:0] depart_reg     [0:NUM_QUEUES-1];
  reg     [NUM_QUEUES-1:0] q_ready_reg;
  reg     [           1:0] select_reg     [0:NUM_QUEUES-1];

  // ---------------------------------------------------------------------------
  // Removal hits per queue
  // ---------------------------------------------------------------------------
  wire    [NUM_QUEUES-1:0] rm_queue_hit;
  integer                  queue;
  integer                  slot;

  genvar queue_index;
  generate
    for (queue_index = 0; queue_index < NUM_QUEUES; queue_index = queue_index + 1) begin : g_queue
      localparam [QUEUE_W-1:0] QUEUE = queue_index;
      assign rm_queue_hit[queue_index] =
          (rm_valid[0] && (rm_queue[0+:QUEUE_W] == QUEUE)) ||
          (rm_valid[1] && (rm_queue[QUEUE_W+:QUEUE_W] == QUEUE));
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Sub-queue control
  // ---------------------------------------------------------------------------
  // An append into an empty sub-queue becomes its cached head directly. A
  // removal points the head at the successor, which a refill fetches unless it
  // is the dummy tail. A refill is dropped when the sub-queue emptied or an
  // append already cached the head, because its RAM read may have met that
  // append's write.
  genvar subq_index;
  generate
    for (subq_index = 0; subq_index < NUM_SUBQ; subq_index = subq_index + 1) begin : g_subq
      localparam [SUBQ_W-1:0] SUBQ = subq_index;
      localparam [DESC_W-1:0] FIRST_TAIL = subq_index / 2;

      wire app_hit0 = app_en[0] && (app_subq[0+:SUBQ_W] == SUBQ);
      wire app_hit1 = app_en[1] && (app_subq[SUBQ_W+:SUBQ_W] == SUBQ);
      wire app_hit = app_hit0 || app_hit1;
      wire [ENTRY_W-1:0] app_data = app_hit1 ? app_entry[ENTRY_W+:ENTRY_W] : app_entry[0+:ENTRY_W];
      wire rm_hit = rm_queue_hit[subq_index/4] && (select_reg[subq_index/4] == SUBQ[1:0]);
      wire fill_hit0 = fill_valid[0] && (fill_subq[0+:SUBQ_W] == SUBQ);
      wire fill_hit1 = fill_valid[1] && (fill_subq[SUBQ_W+:SUBQ_W] == SUBQ);
      wire               fill_hit = (fill_hit0 || fill_hit1) && !head_valid_reg[subq_index] &&
          !empty_reg[subq_index];
      wire [ENTRY_W-1:0] fill_data = fill_hit1 ? fill_entry[ENTRY_W+:ENTRY_W] : fill_entry[0+:ENTRY_W];
      wire [DESC_W-1:0] head_next = head_entry_reg[subq_index][NEXT_LSB+:DESC_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          head_valid_reg[subq_index] <= 1'b0;
          empty_reg[subq_index]      <= 1'b1;
          tail_reg[subq_index]       <= FIRST_TAIL;
          head_desc_reg[subq_index]  <= FIRST_TAIL;
        end else begin
          if (app_hit) begin
            tail_reg[subq_index]  <= app_data[NEXT_LSB+:DESC_W];
            empty_reg[subq_index] <= 1'b0;
            if (empty_reg[subq_index]) head_valid_reg[subq_index] <= 1'b1;
          end
          if (rm_hit) begin
            head_valid_reg[subq_index] <= 1'b0;
            head_desc_reg[subq_index]  <= head_next;
            if (!app_hit) empty_reg[subq_index] <= (head_next == tail_reg[subq_index]);
          end
          if (fill_hit) head_valid_reg[subq_index] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (app_hit && empty_reg[subq_index]) head_entry_reg[subq_index] <= app_data;
        else if (fill_hit) head_entry_reg[subq_index] <= fill_data;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Departure numbers and readiness
  // ---------------------------------------------------------------------------
  // Readiness is computed from the registered heads, so a removed queue is
  // forced low for the one cycle in which its old head is still visible.
  reg [NUM_QUEUES-1:0] q_ready_next;
  reg [           1:0] select_next  [0:NUM_QUEUES-1];
  reg [           3:0] match;

  always @(*) begin
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin
      for (slot = 0; slot < 4; slot = slot + 1) begin
        match[slot] = head_valid_reg[queue*4+slot] &&
            (head_entry_reg[queue*4+slot][SEQ_LSB+:SEQ_W] == depart_reg[queue]);
      end
      q_ready_next[queue] = (|match) && !rm_queue_hit[queue];
      select_next[queue]  = {match[3] | match[2], match[3] | match[1]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      q_ready_reg <= {NUM_QUEUES{1'b0}};
      for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin
        depart_reg[queue] <= {SEQ_W{1'b0}};
        select_reg[queue] <= 2'd0;
      end
    end else begin
      q_ready_reg <= q_ready_next;
      for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin
        select_reg[queue] <= select_next[queue];
        if (rm_queue_hit[queue]) depart_reg[queue] <= depart_reg[queue] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Removal and append look-ups
  // ---------------------------------------------------------------------------
  // The four heads of the queue are selected first and the registered slot
  // picks among them, to keep the slot look-up off the wide multiplexer.
  genvar lane;
  genvar way;
  generate
    for (lane = 0; lane < L; lane = lane + 1) begin : g_port
      wire [QUEUE_W-1:0] rm_queue_index = rm_queue[lane*QUEUE_W+:QUEUE_W];
      wire [        1:0] slot_index = select_reg[rm_queue_index];
      wire [ENTRY_W-1:0] way_entry                                        [0:3];
      wire [ DESC_W-1:0] way_desc                                         [0:3];

      for (way = 0; way < 4; way = way + 1) begin : g_way
        assign way_entry[way] = head_entry_reg[{rm_queue_index, way[1:0]}];
        assign way_desc[way]  = head_desc_reg[{rm_queue_index, way[1:0]}];
      end

      assign rm_entry[lane*ENTRY_W+:ENTRY_W] = way_entry[slot_index];
      assign rm_desc[lane*DESC_W+:DESC_W]    = way_desc[slot_index];
      assign rm_select[lane*2+:2]            = slot_index;
      assign app_tail[lane*DESC_W+:DESC_W]   = tail_reg[app_subq[lane*SUBQ_W+:SUBQ_W]];
    end
  endgenerate

  assign q_ready = q_ready_reg;

endmodule
