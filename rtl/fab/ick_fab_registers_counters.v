// =============================================================================
// ick_fab_registers_counters.v : receive, transmit and link event counters
// =============================================================================
`include "ick_fab_defs.vh"

module ick_fab_registers_counters #(
    `include "ick_fab_params.vh"
) (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire                                          access_valid,
    input  wire                                          access_write,
    input  wire [               `ICK_FAB_APB_ADDR_W-1:0] access_addr,
    input  wire [                                  31:0] access_wmask,
    output wire                                          resp_hit,
    output wire [                                  31:0] resp_data,
    output wire [                                   2:0] error_event,
    input  wire [                    `ICK_FAB_LANES-1:0] tx_event_valid,
    input  wire [             `ICK_FAB_LANES*NODE_W-1:0] tx_event_dest,
    input  wire [`ICK_FAB_LANES*`ICK_FAB_TX_EVENT_W-1:0] tx_event_kind,
    input  wire [                    `ICK_FAB_LANES-1:0] release_valid,
    input  wire [             `ICK_FAB_LANES*NODE_W-1:0] release_src,
    input  wire                                          skip_valid,
    input  wire [                            NODE_W-1:0] skip_src,
    input  wire [                    `ICK_FAB_LANES-1:0] drop_valid,
    input  wire [             `ICK_FAB_LANES*NODE_W-1:0] drop_src,
    input  wire [    `ICK_FAB_LANES*`ICK_FAB_DROP_W-1:0] drop_cause,
    input  wire                                          flushed_valid,
    input  wire [                            NODE_W-1:0] flushed_src,
    input  wire [                             OCC_W-1:0] flushed_cells,
    input  wire                                          status_down_valid,
    input  wire [                            NODE_W-1:0] status_down_src,
    input  wire [                         NUM_LINKS-1:0] link_sent,
    input  wire [                         NUM_LINKS-1:0] link_discarded,
    input  wire [                         NUM_LINKS-1:0] link_received,
    input  wire [                         NUM_LINKS-1:0] link_check_error,
    input  wire [                         NUM_LINKS-1:0] link_header_error
);

  localparam L = `ICK_FAB_LANES;
  localparam COUNTER_W = `ICK_FAB_COUNTER_W;
  localparam TX_EVENT_W = `ICK_FAB_TX_EVENT_W;
  localparam DROP_W = `ICK_FAB_DROP_W;

  // Address fields of the counter blocks
  localparam INDEX_W = 5;
  localparam ROW_W = (NODE_W > LINK_ID_W) ? NODE_W : LINK_ID_W;
  localparam SLOT_W = 3;
  localparam GROUP_W = 2;
  localparam [GROUP_W-1:0] GROUP_NONE = 2'd0;
  localparam [GROUP_W-1:0] GROUP_RX = 2'd1;
  localparam [GROUP_W-1:0] GROUP_TX = 2'd2;
  localparam [GROUP_W-1:0] GROUP_LINK = 2'd3;
  localparam [INDEX_W:0] NODE_COUNT = NUM_NODES[INDEX_W:0];
  localparam [INDEX_W:0] LINK_COUNT = NUM_LINKS[INDEX_W:0];

  // Counters of each block, by word
  localparam RX_COUNTERS = 7;
  localparam TX_COUNTERS = 3;
  localparam LINK_COUNTERS = 5;
  localparam RX_SLOTS = 8;
  localparam TX_SLOTS = 4;
  localparam LINK_SLOTS = 8;

  localparam RX_DELIVERED = 0;
  localparam RX_LOST = 1;
  localparam RX_STALE = 2;
  localparam RX_DUPLICATE = 3;
  localparam RX_OUT_OF_WINDOW = 4;
  localparam RX_FLOW_DOWN = 5;
  localparam RX_RESTART = 6;

  localparam ERROR_OUT_OF_WINDOW = 0;
  localparam ERROR_NO_CREDIT = 1;
  localparam ERROR_LINK_DISCARDED = 2;

  // ---------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------
  wire [3:0] block = access_addr[15:12];
  wire aligned = (access_addr[1:0] == 2'b00);
  wire [INDEX_W-1:0] rx_index = access_addr[9:5];
  wire [SLOT_W-1:0] rx_slot = access_addr[4:2];
  wire [INDEX_W-1:0] tx_index = access_addr[8:4];
  wire [SLOT_W-1:0] tx_slot = {1'b0, access_addr[3:2]};
  wire [INDEX_W-1:0] link_index = {2'b00, access_addr[7:5]};
  wire [SLOT_W-1:0] link_slot = access_addr[4:2];

  wire rx_hit = (block == 4'h1) && (access_addr[11:10] == 2'b00) &&
                ({1'b0, rx_index} < NODE_COUNT) && (rx_slot < RX_COUNTERS);
  wire tx_hit = (block == 4'h2) && (access_addr[11:9] == 3'b000) &&
                ({1'b0, tx_index} < NODE_COUNT) && (tx_slot < TX_COUNTERS);
  wire link_hit = (block == 4'h3) && (access_addr[11:8] == 4'h0) &&
                  ({1'b0, link_index} < LINK_COUNT) && (link_slot < LINK_COUNTERS);

  reg decode_valid_reg;
  reg [GROUP_W-1:0] decode_group_reg;
  reg [ROW_W-1:0] decode_index_reg;
  reg [SLOT_W-1:0] decode_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      decode_valid_reg <= 1'b0;
      decode_group_reg <= GROUP_NONE;
      decode_index_reg <= {ROW_W{1'b0}};
      decode_slot_reg  <= {SLOT_W{1'b0}};
    end else begin
      decode_valid_reg <= access_valid;
      if (access_valid) begin
        if (!aligned) decode_group_reg <= GROUP_NONE;
        else if (rx_hit) decode_group_reg <= GROUP_RX;
        else if (tx_hit) decode_group_reg <= GROUP_TX;
        else if (link_hit) decode_group_reg <= GROUP_LINK;
        else decode_group_reg <= GROUP_NONE;
        decode_index_reg <= rx_hit ? rx_index[ROW_W-1:0] : tx_hit ? tx_index[ROW_W-1:0] :
            link_index[ROW_W-1:0];
        decode_slot_reg <= rx_hit ? rx_slot : tx_hit ? tx_slot : link_slot;
      end
    end
  end

  wire decode_hit = decode_valid_reg && (decode_group_reg != GROUP_NONE);

  // Clear selects are decoded one-hot from the access, so each counter sees
  // its clear through a single gate.
  wire access_clear = access_valid && aligned && access_write && (access_wmask != 32'd0);

  reg [NUM_NODES-1:0] rx_clear_row_reg;
  reg [NUM_NODES-1:0] tx_clear_row_reg;
  reg [NUM_LINKS-1:0] link_clear_row_reg;
  reg [RX_COUNTERS-1:0] clear_slot_reg;

  wire [SLOT_W-1:0] access_slot = rx_hit ? rx_slot : tx_hit ? tx_slot : link_slot;
  wire [NUM_NODES-1:0] rx_row_hot;
  wire [NUM_NODES-1:0] tx_row_hot;
  wire [NUM_LINKS-1:0] link_row_hot;
  wire [RX_COUNTERS-1:0] slot_hot;

  genvar row;
  generate
    for (row = 0; row < NUM_NODES; row = row + 1) begin : g_node_hot
      assign rx_row_hot[row] = (rx_index == row);
      assign tx_row_hot[row] = (tx_index == row);
    end
    for (row = 0; row < NUM_LINKS; row = row + 1) begin : g_link_hot
      assign link_row_hot[row] = (link_index == row);
    end
    for (row = 0; row < RX_COUNTERS; row = row + 1) begin : g_slot_hot
      assign slot_hot[row] = (access_slot == row);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_clear_row_reg   <= {NUM_NODES{1'b0}};
      tx_clear_row_reg   <= {NUM_NODES{1'b0}};
      link_clear_row_reg <= {NUM_LINKS{1'b0}};
      clear_slot_reg     <= {RX_COUNTERS{1'b0}};
    end else begin
      rx_clear_row_reg   <= {NUM_NODES{access_clear && rx_hit}} & rx_row_hot;
      tx_clear_row_reg   <= {NUM_NODES{access_clear && tx_hit}} & tx_row_hot;
      link_clear_row_reg <= {NUM_LINKS{access_clear && link_hit}} & link_row_hot;
      clear_slot_reg     <= slot_hot;
    end
  end

  // ---------------------------------------------------------------------------
  // Receive counters per source
  // ---------------------------------------------------------------------------
  localparam [OCC_W-3:0] PAD = {(OCC_W - 2) {1'b0}};

  function [1:0] ones;
    input [2:0] bits;
    ones = {1'b0, bits[0]} + {1'b0, bits[1]} + {1'b0, bits[2]};
  endfunction

  wire [NUM_NODES*RX_SLOTS*COUNTER_W-1:0] rx_counts;

  genvar node;
  genvar lane;
  genvar slot;
  generate
    for (node = 0; node < NUM_NODES; node = node + 1) begin : g_source
      wire [L-1:0] released;
      wire [L-1:0] dropped_stale;
      wire [L-1:0] dropped_duplicate;
      wire [L-1:0] dropped_window;
      wire [L-1:0] dropped_flow_down;

      for (lane = 0; lane < L; lane = lane + 1) begin : g_lane
        wire from_node = drop_valid[lane] && (drop_src[lane*NODE_W+:NODE_W] == node);
        wire [DROP_W-1:0] cause = drop_cause[lane*DROP_W+:DROP_W];

        assign released[lane] = release_valid[lane] && (release_src[lane*NODE_W+:NODE_W] == node);
        assign dropped_stale[lane] = from_node && (cause == `ICK_FAB_DROP_STALE);
        assign dropped_duplicate[lane] = from_node && (cause == `ICK_FAB_DROP_DUPLICATE);
        assign dropped_window[lane] = from_node && (cause == `ICK_FAB_DROP_WINDOW);
        assign dropped_flow_down[lane] = from_node && (cause == `ICK_FAB_DROP_FLOW_DOWN);
      end

      wire skipped = skip_valid && (skip_src == node);
      wire status_dropped = status_down_valid && (status_down_src == node);
      wire flushed = flushed_valid && (flushed_src == node);

      // Increments by word, each in the low bits of its field
      wire [RX_COUNTERS*OCC_W-1:0] increment;
      assign increment[RX_DELIVERED*OCC_W+:OCC_W] = {PAD, ones({1'b0, released})};
      assign increment[RX_LOST*OCC_W+:OCC_W] = {PAD, ones({2'b00, skipped})};
      assign increment[RX_STALE*OCC_W+:OCC_W] = {PAD, ones({1'b0, dropped_stale})};
      assign increment[RX_DUPLICATE*OCC_W+:OCC_W] = {PAD, ones({1'b0, dropped_duplicate})};
      assign increment[RX_OUT_OF_WINDOW*OCC_W+:OCC_W] = {PAD, ones({1'b0, dropped_window})};
      assign increment[RX_FLOW_DOWN*OCC_W+:OCC_W] = {
        PAD, ones({status_dropped, dropped_flow_down})
      };
      assign increment[RX_RESTART*OCC_W+:OCC_W] = flushed ? flushed_cells : {OCC_W{1'b0}};

      wire row_clear = rx_clear_row_reg[node];

      for (slot = 0; slot < RX_SLOTS; slot = slot + 1) begin : g_slot
        localparam BASE = (node * RX_SLOTS + slot) * COUNTER_W;
        localparam INC_W = (slot == RX_RESTART) ? OCC_W : 2;
        if (slot < RX_COUNTERS) begin : g_count
          // verilator lint_off UNUSEDSIGNAL
          wire [OCC_W-1:0] field = increment[slot*OCC_W+:OCC_W];
          // verilator lint_on UNUSEDSIGNAL

          ick_fab_registers_counter #(
              .INC_W    (INC_W),
              .COUNTER_W(COUNTER_W)
          ) u_counter (
              .clk      (clk),
              .rst_n    (rst_n),
              .increment(field[INC_W-1:0]),
              .clear    (row_clear && clear_slot_reg[slot]),
              .count    (rx_counts[BASE+:COUNTER_W])
          );
        end else begin : g_unmapped
          assign rx_counts[BASE+:COUNTER_W] = {COUNTER_W{1'b0}};
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Transmit counters per destination
  // ---------------------------------------------------------------------------
  wire [NUM_NODES*TX_SLOTS*COUNTER_W-1:0] tx_counts;

  generate
    for (node = 0; node < NUM_NODES; node = node + 1) begin : g_destination
      wire row_clear = tx_clear_row_reg[node];

      for (slot = 0; slot < TX_SLOTS; slot = slot + 1) begin : g_slot
        localparam BASE = (node * TX_SLOTS + slot) * COUNTER_W;
        if (slot < TX_COUNTERS) begin : g_count
          // Transmit counter words follow the outcome codes
          wire [L-1:0] outcome;
          for (lane = 0; lane < L; lane = lane + 1) begin : g_lane
            assign outcome[lane] = tx_event_valid[lane] &&
                (tx_event_dest[lane*NODE_W+:NODE_W] == node) &&
                (tx_event_kind[lane*TX_EVENT_W+:TX_EVENT_W] == slot);
          end

          ick_fab_registers_counter #(
              .INC_W    (2),
              .COUNTER_W(COUNTER_W)
          ) u_counter (
              .clk      (clk),
              .rst_n    (rst_n),
              .increment({1'b0, outcome[0]} + {1'b0, outcome[1]}),
              .clear    (row_clear && clear_slot_reg[slot]),
              .count    (tx_counts[BASE+:COUNTER_W])
          );
        end else begin : g_unmapped
          assign tx_counts[BASE+:COUNTER_W] = {COUNTER_W{1'b0}};
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Link counters
  // ---------------------------------------------------------------------------
  // Padded to a power of two of links, so the read select stays in range
  localparam LINK_ROWS = 1 << LINK_ID_W;
  wire [LINK_ROWS*LINK_SLOTS*COUNTER_W-1:0] link_counts;

  generate
    if (LINK_ROWS > NUM_LINKS) begin : g_link_padding
      assign link_counts[LINK_ROWS*LINK_SLOTS*COUNTER_W-1:NUM_LINKS*LINK_SLOTS*COUNTER_W] = {
        ((LINK_ROWS - NUM_LINKS) * LINK_SLOTS * COUNTER_W) {1'b0}
      };
    end
  endgenerate

  genvar link;
  generate
    for (link = 0; link < NUM_LINKS; link = link + 1) begin : g_link
      wire [LINK_COUNTERS-1:0] link_event = {
        link_discarded[link],
        link_header_error[link],
        link_check_error[link],
        link_received[link],
        link_sent[link]
      };
      wire row_clear = link_clear_row_reg[link];

      for (slot = 0; slot < LINK_SLOTS; slot = slot + 1) begin : g_slot
        localparam BASE = (link * LINK_SLOTS + slot) * COUNTER_W;
        if (slot < LINK_COUNTERS) begin : g_count
          ick_fab_registers_counter #(
              .INC_W    (1),
              .COUNTER_W(COUNTER_W)
          ) u_counter (
              .clk      (clk),
              .rst_n    (rst_n),
              .increment(link_event[slot]),
              .clear    (row_clear && clear_slot_reg[slot]),
              .count    (link_counts[BASE+:COUNTER_W])
          );
        end else begin : g_unmapped
          assign link_counts[BASE+:COUNTER_W] = {COUNTER_W{1'b0}};
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Sticky error events
  // ---------------------------------------------------------------------------
  // Registered like the counter increments, so a flag and a counter read in
  // one access agree.
  reg [2:0] error_event_reg;

  wire window_drop = (drop_valid[0] && (drop_cause[0+:DROP_W] == `ICK_FAB_DROP_WINDOW)) ||
                     (drop_valid[1] && (drop_cause[DROP_W+:DROP_W] == `ICK_FAB_DROP_WINDOW));
  wire no_credit = (tx_event_valid[0] &&
                    (tx_event_kind[0+:TX_EVENT_W] == `ICK_FAB_TX_NO_CREDIT)) ||
                   (tx_event_valid[1] &&
                    (tx_event_kind[TX_EVENT_W+:TX_EVENT_W] == `ICK_FAB_TX_NO_CREDIT));

  always @(posedge clk) begin
    if (!rst_n) begin
      error_event_reg <= 3'b000;
    end else begin
      error_event_reg[ERROR_OUT_OF_WINDOW]  <= window_drop;
      error_event_reg[ERROR_NO_CREDIT]      <= no_credit;
      error_event_reg[ERROR_LINK_DISCARDED] <= |link_discarded;
    end
  end

  // ---------------------------------------------------------------------------
  // Read select
  // ---------------------------------------------------------------------------
  wire [NODE_W+SLOT_W-1:0] rx_entry = {decode_index_reg[NODE_W-1:0], decode_slot_reg};
  wire [NODE_W+SLOT_W-2:0] tx_entry = {decode_index_reg[NODE_W-1:0], decode_slot_reg[1:0]};
  wire [LINK_ID_W+SLOT_W-1:0] link_entry = {decode_index_reg[LINK_ID_W-1:0], decode_slot_reg};

  reg resp_hit_reg;
  reg [31:0] resp_data_reg;
  reg [31:0] count_word;

  always @(*) begin
    case (decode_group_reg)
      GROUP_RX:   count_word = rx_counts[rx_entry*COUNTER_W+:COUNTER_W];
      GROUP_TX:   count_word = tx_counts[tx_entry*COUNTER_W+:COUNTER_W];
      GROUP_LINK: count_word = link_counts[link_entry*COUNTER_W+:COUNTER_W];
      default:    count_word = 32'd0;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_hit_reg  <= 1'b0;
      resp_data_reg <= 32'd0;
    end else begin
      resp_hit_reg  <= decode_hit;
      resp_data_reg <= decode_hit ? count_word : 32'd0;
    end
  end

  assign resp_hit    = resp_hit_reg;
  assign resp_data   = resp_data_reg;
  assign error_event = error_event_reg;

endmodule
