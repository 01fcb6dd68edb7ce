// =============================================================================
// ick_fab_link_tx.v : data cell queue and link output registers
// =============================================================================
`include "ick_fab_defs.vh"

module ick_fab_link_tx #(
    `include "ick_fab_params.vh"
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [                NODE_W-1:0] cfg_node_id,
    input  wire                              node_active,
    input  wire [             NUM_LINKS-1:0] cfg_link_enable,
    input  wire [             NUM_LINKS-1:0] link_up,
    input  wire [        `ICK_FAB_LANES-1:0] cell_valid,
    input  wire [ `ICK_FAB_LANES*NODE_W-1:0] cell_dest,
    input  wire [`ICK_FAB_LANES*COUNT_W-1:0] cell_seq,
    input  wire [        `ICK_FAB_LANES-1:0] cell_eop,
    input  wire [ `ICK_FAB_LANES*DATA_W-1:0] cell_data,
    output wire [    `ICK_FAB_TX_ROOM_W-1:0] cell_room,
    input  wire                              credit_msg_valid,
    output wire                              credit_msg_ready,
    input  wire [                NODE_W-1:0] credit_msg_dest,
    input  wire [               COUNT_W-1:0] credit_msg_limit,
    input  wire [               COUNT_W-1:0] credit_msg_base,
    input  wire                              credit_msg_ack,
    input  wire                              credit_msg_resync,
    input  wire                              status_msg_valid,
    output wire                              status_msg_ready,
    input  wire [                NODE_W-1:0] status_msg_dest,
    input  wire [               COUNT_W-1:0] status_msg_number,
    input  wire [               COUNT_W-1:0] status_msg_sent,
    input  wire [             BACKLOG_W-1:0] status_msg_backlog,
    input  wire                              status_msg_init,
    output wire [             NUM_LINKS-1:0] m_link_valid,
    input  wire [             NUM_LINKS-1:0] m_link_ready,
    output wire [      NUM_LINKS*LINK_W-1:0] m_link_word,
    output wire [             NUM_LINKS-1:0] link_sent,
    output wire [             NUM_LINKS-1:0] link_discarded
);

  localparam LANES = `ICK_FAB_LANES;
  localparam TYPE_W = `ICK_FAB_TYPE_W;
  localparam ROOM_W = `ICK_FAB_TX_ROOM_W;
  localparam SOURCE_LSB = TYPE_W;
  localparam DEST_LSB = TYPE_W + NODE_W;
  localparam MSG_W = NODE_W + BODY_W;
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_PTR_W = 3;
  localparam HOLD_DEPTH = 2;
  // Ranks and slots are compared with the item count, which reaches 4 even
  // at two links
  localparam RANK_W = LINK_ID_W + 2;

  // Placement order of the items of one cycle
  localparam ITEMS = 4;
  localparam ITEM_CREDIT = 0;
  localparam ITEM_STATUS = 1;
  localparam ITEM_FIRST = 2;
  localparam ITEM_SECOND = 3;

  integer link;
  integer other;
  integer entry;

  // ===========================================================================
  // Control message holding registers
  // ===========================================================================
  // Each message type has two entries, so that the registered ready can stay
  // high while one message per cycle is placed. While the node is not active
  // both are kept empty, so a message handed over then is dropped.
  reg [BODY_W-1:0] credit_body;
  reg [BODY_W-1:0] status_body;

  always @* begin
    credit_body = {BODY_W{1'b0}};
    credit_body[`ICK_FAB_CREDIT_LIMIT+:COUNT_W] = credit_msg_limit;
    credit_body[`ICK_FAB_CREDIT_BASE+:COUNT_W] = credit_msg_base;
    credit_body[`ICK_FAB_CREDIT_ACK] = credit_msg_ack;
    credit_body[`ICK_FAB_CREDIT_RESYNC] = credit_msg_resync;

    status_body = {BODY_W{1'b0}};
    status_body[`ICK_FAB_STATUS_NUMBER+:COUNT_W] = status_msg_number;
    status_body[`ICK_FAB_STATUS_SENT+:COUNT_W] = status_msg_sent;
    status_body[`ICK_FAB_STATUS_BACKLOG+:BACKLOG_W] = status_msg_backlog;
    status_body[`ICK_FAB_STATUS_INIT] = status_msg_init;
  end

  wire [        1:0] hold_push;
  wire [2*MSG_W-1:0] hold_in;
  wire [        1:0] hold_pop;
  wire [        1:0] hold_valid;
  wire [2*MSG_W-1:0] hold_msg;
  wire [        1:0] hold_ready;

  assign hold_push = {status_msg_valid && status_msg_ready, credit_msg_valid && credit_msg_ready};
  assign hold_in   = {status_body, status_msg_dest, credit_body, credit_msg_dest};

  genvar control;
  generate
    for (control = 0; control < 2; control = control + 1) begin : g_hold
      reg [MSG_W-1:0] entry_reg [0:HOLD_DEPTH-1];
      reg [      1:0] fill_reg;
      reg [      1:0] fill_next;
      reg             ready_reg;

      always @* begin
        fill_next = fill_reg;
        if (hold_pop[control]) fill_next = fill_next - 1'b1;
        if (hold_push[control]) fill_next = fill_next + 1'b1;
        if (!node_active) fill_next = 2'd0;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          fill_reg  <= 2'd0;
          ready_reg <= 1'b0;
        end else begin
          fill_reg  <= fill_next;
          ready_reg <= (fill_next < HOLD_DEPTH);
        end
      end

      // Entry 0 is the head, entry 1 moves up when the head leaves
      always @(posedge clk) begin
        if (hold_pop[control]) entry_reg[0] <= entry_reg[1];
        if (hold_push[control]) begin
          if (fill_reg == (hold_pop[control] ? 2'd1 : 2'd0)) begin
            entry_reg[0] <= hold_in[control*MSG_W+:MSG_W];
          end else begin
            entry_reg[1] <= hold_in[control*MSG_W+:MSG_W];
          end
        end
      end

      assign hold_valid[control]            = (fill_reg != 2'd0);
      assign hold_msg[control*MSG_W+:MSG_W] = entry_reg[0];
      assign hold_ready[control]            = ready_reg;
    end
  endgenerate

  assign credit_msg_ready = hold_ready[0];
  assign status_msg_ready = hold_ready[1];

  // ===========================================================================
  // Data cell queue
  // ===========================================================================
  // The entries are written even while the node is not active. The pointers
  // and the count are cleared then, so those writes are never read.
  reg     [      MSG_W-1:0] queue_reg   [0:QUEUE_DEPTH-1];
  reg     [QUEUE_PTR_W-1:0] head_reg;
  reg     [QUEUE_PTR_W-1:0] tail_reg;
  reg     [     ROOM_W-1:0] count_reg;
  wire    [            1:0] data_pops;

  // Lane cells as queue entries, packed so the first valid one comes first
  reg     [     BODY_W-1:0] lane_body   [      0:LANES-1];
  reg     [      MSG_W-1:0] lane_msg    [      0:LANES-1];
  reg     [      MSG_W-1:0] write_first;
  reg     [            1:0] writes;
  integer                   lane;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_body[lane] = {BODY_W{1'b0}};
      lane_body[lane][`ICK_FAB_DATA_SEQ+:COUNT_W] = cell_seq[lane*COUNT_W+:COUNT_W];
      lane_body[lane][`ICK_FAB_DATA_EOP] = cell_eop[lane];
      lane_body[lane][`ICK_FAB_DATA_PAYLOAD+:DATA_W] = cell_data[lane*DATA_W+:DATA_W];
      lane_msg[lane] = {lane_body[lane], cell_dest[lane*NODE_W+:NODE_W]};
    end
    write_first = cell_valid[0] ? lane_msg[0] : lane_msg[1];
    writes      = {1'b0, cell_valid[0]} + {1'b0, cell_valid[1]};
  end

  wire [QUEUE_PTR_W-1:0] tail_second = tail_reg + 1'b1;
  wire [QUEUE_PTR_W-1:0] head_second = head_reg + 1'b1;

  always @(posedge clk) begin
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      if ((writes != 2'd0) && (tail_reg == entry[QUEUE_PTR_W-1:0])) begin
        queue_reg[entry] <= write_first;
      end
      if ((writes == 2'd2) && (tail_second == entry[QUEUE_PTR_W-1:0])) begin
        queue_reg[entry] <= lane_msg[1];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !node_active) begin
      head_reg  <= {QUEUE_PTR_W{1'b0}};
      tail_reg  <= {QUEUE_PTR_W{1'b0}};
      count_reg <= {ROOM_W{1'b0}};
    end else begin
      head_reg <= head_reg + {1'b0, data_pops};
      tail_reg <= tail_reg + {1'b0, writes};
      count_reg <= count_reg + {{(ROOM_W - 2) {1'b0}}, writes} - {{(ROOM_W - 2) {1'b0}}, data_pops};
    end
  end

  assign cell_room = QUEUE_DEPTH[ROOM_W-1:0] - count_reg;

  // ===========================================================================
  // Items offered this cycle
  // ===========================================================================
  reg [ ITEMS-1:0] item_valid;
  reg [ MSG_W-1:0] item_msg   [0:ITEMS-1];
  reg [TYPE_W-1:0] item_type  [0:ITEMS-1];

  always @* begin
    item_valid[ITEM_CREDIT] = hold_valid[0];
    item_valid[ITEM_STATUS] = hold_valid[1];
    item_valid[ITEM_FIRST]  = (count_reg != {ROOM_W{1'b0}});
    item_valid[ITEM_SECOND] = (count_reg > 1);
    item_msg[ITEM_CREDIT]   = hold_msg[0+:MSG_W];
    item_msg[ITEM_STATUS]   = hold_msg[MSG_W+:MSG_W];
    item_msg[ITEM_FIRST]    = queue_reg[head_reg];
    item_msg[ITEM_SECOND]   = queue_reg[head_second];
    item_type[ITEM_CREDIT]  = `ICK_FAB_TYPE_CREDIT;
    item_type[ITEM_STATUS]  = `ICK_FAB_TYPE_STATUS;
    item_type[ITEM_FIRST]   = `ICK_FAB_TYPE_DATA;
    item_type[ITEM_SECOND]  = `ICK_FAB_TYPE_DATA;
  end

  // Slot of each item among the valid ones, control first
  wire [RANK_W-1:0] credit_slot = {RANK_W{1'b0}};
  wire [RANK_W-1:0] status_slot = {{(RANK_W - 1) {1'b0}}, item_valid[ITEM_CREDIT]};
  wire [RANK_W-1:0] first_slot = status_slot + item_valid[ITEM_STATUS];
  wire [RANK_W-1:0] second_slot = first_slot + 1'b1;

  // ===========================================================================
  // Free links in rotating order
  // ===========================================================================
  reg [NUM_LINKS-1:0] link_up_reg;
  reg [NUM_LINKS-1:0] valid_reg;
  reg [LINK_ID_W-1:0] pointer_reg;
  reg [NUM_LINKS-1:0] usable;
  reg [NUM_LINKS-1:0] free;
  reg [LINK_ID_W-1:0] distance[0:NUM_LINKS-1];
  reg [RANK_W-1:0] rank[0:NUM_LINKS-1];
  reg [RANK_W-1:0] free_count;

  always @* begin
    for (link = 0; link < NUM_LINKS; link = link + 1) begin
      usable[link] = link_up_reg[link] && cfg_link_enable[link];
      free[link] = node_active && usable[link] && (!valid_reg[link] || m_link_ready[link]);
      distance[link] = link[LINK_ID_W-1:0] - pointer_reg;
      if (link[LINK_ID_W-1:0] < pointer_reg) begin
        distance[link] = distance[link] + NUM_LINKS[LINK_ID_W-1:0];
      end
    end
    free_count = {RANK_W{1'b0}};
    for (link = 0; link < NUM_LINKS; link = link + 1) begin
      free_count = free_count + free[link];
      rank[link] = {RANK_W{1'b0}};
      for (other = 0; other < NUM_LINKS; other = other + 1) begin
        if (free[other] && (distance[other] < distance[link])) rank[link] = rank[link] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Placement
  // ===========================================================================
  // A free link of rank r takes the item in slot r. The pointer moves past
  // the last link that took an item.
  reg [NUM_LINKS-1:0] place;
  reg [NUM_LINKS-1:0] last_placed;
  reg [    ITEMS-1:0] placed;
  reg [   LINK_W-1:0] place_word   [0:NUM_LINKS-1];
  reg [    MSG_W-1:0] place_msg;
  reg [   TYPE_W-1:0] place_type;
  reg [   RANK_W-1:0] item_count;
  reg [   RANK_W-1:0] placed_count;
  reg [LINK_ID_W-1:0] pointer_next;

  always @* begin
    item_count = {RANK_W{1'b0}};
    for (entry = 0; entry < ITEMS; entry = entry + 1) begin
      item_count = item_count + item_valid[entry];
    end
    placed_count = (free_count < item_count) ? free_count : item_count;

    placed[ITEM_CREDIT] = item_valid[ITEM_CREDIT] && (credit_slot < free_count);
    placed[ITEM_STATUS] = item_valid[ITEM_STATUS] && (status_slot < free_count);
    placed[ITEM_FIRST] = item_valid[ITEM_FIRST] && (first_slot < free_count);
    placed[ITEM_SECOND] = item_valid[ITEM_SECOND] && (second_slot < free_count);

    pointer_next = pointer_reg;
    for (link = 0; link < NUM_LINKS; link = link + 1) begin
      place[link] = free[link] && (rank[link] < placed_count);
      last_placed[link] = place[link] && (rank[link] == placed_count - 1'b1);
      if (last_placed[link]) begin
        pointer_next = (link == NUM_LINKS - 1) ? {LINK_ID_W{1'b0}} : link[LINK_ID_W-1:0] + 1'b1;
      end

      if (item_valid[ITEM_CREDIT] && (rank[link] == credit_slot)) begin
        place_msg  = item_msg[ITEM_CREDIT];
        place_type = item_type[ITEM_CREDIT];
      end else if (item_valid[ITEM_STATUS] && (rank[link] == status_slot)) begin
        place_msg  = item_msg[ITEM_STATUS];
        place_type = item_type[ITEM_STATUS];
      end else if (rank[link] == first_slot) begin
        place_msg  = item_msg[ITEM_FIRST];
        place_type = item_type[ITEM_FIRST];
      end else begin
        place_msg  = item_msg[ITEM_SECOND];
        place_type = item_type[ITEM_SECOND];
      end

      place_word[link][`ICK_FAB_HDR_TYPE+:TYPE_W] = place_type;
      place_word[link][SOURCE_LSB+:NODE_W] = cfg_node_id;
      place_word[link][DEST_LSB+:NODE_W] = place_msg[0+:NODE_W];
      place_word[link][HEADER_W+:BODY_W] = place_msg[NODE_W+:BODY_W];
    end
  end

  assign hold_pop  = placed[ITEM_STATUS:ITEM_CREDIT];
  assign data_pops = {1'b0, placed[ITEM_FIRST]} + {1'b0, placed[ITEM_SECOND]};

  // ===========================================================================
  // Link output registers
  // ===========================================================================
  // A word waits for ready. A word still not taken once its link is no
  // longer usable (registered link_up low, or the link disabled) is discarded.
  // A word not taken in the first cycle in which the node is not active is
  // dropped without a count, like the queued words.
  reg [NUM_LINKS-1:0] sent_reg;
  reg [NUM_LINKS-1:0] discarded_reg;
  reg [   LINK_W-1:0] word_reg      [0:NUM_LINKS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      link_up_reg   <= {NUM_LINKS{1'b0}};
      valid_reg     <= {NUM_LINKS{1'b0}};
      pointer_reg   <= {LINK_ID_W{1'b0}};
      sent_reg      <= {NUM_LINKS{1'b0}};
      discarded_reg <= {NUM_LINKS{1'b0}};
    end else begin
      link_up_reg   <= link_up;
      valid_reg     <= place | (valid_reg & ~m_link_ready & usable & {NUM_LINKS{node_active}});
      pointer_reg   <= pointer_next;
      sent_reg      <= valid_reg & m_link_ready;
      discarded_reg <= valid_reg & ~m_link_ready & ~usable & {NUM_LINKS{node_active}};
    end
  end

  always @(posedge clk) begin
    for (link = 0; link < NUM_LINKS; link = link + 1) begin
      if (place[link]) word_reg[link] <= place_word[link];
    end
  end

  genvar output_link;
  generate
    for (output_link = 0; output_link < NUM_LINKS; output_link = output_link + 1) begin : g_link
      assign m_link_word[output_link*LINK_W+:LINK_W] = word_reg[output_link];
    end
  endgenerate

  assign m_link_valid   = valid_reg;
  assign link_sent      = sent_reg;
  assign link_discarded = discarded_reg;

endmodule
