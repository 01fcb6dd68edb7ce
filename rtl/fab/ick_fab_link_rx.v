// =============================================================================
// ick_fab_link_rx.v : link input FIFOs, header checks and merge
// =============================================================================
`include "ick_fab_defs.vh"

module ick_fab_link_rx #(
    `include "ick_fab_params.vh"
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [                NODE_W-1:0] cfg_node_id,
    input  wire                              node_active,
    input  wire [             NUM_LINKS-1:0] s_link_valid,
    output wire [             NUM_LINKS-1:0] s_link_ready,
    input  wire [      NUM_LINKS*LINK_W-1:0] s_link_word,
    input  wire [             NUM_LINKS-1:0] s_link_error,
    output wire [        `ICK_FAB_LANES-1:0] arrival_valid,
    input  wire                              arrival_ready,
    output wire [ `ICK_FAB_LANES*NODE_W-1:0] arrival_src,
    output wire [`ICK_FAB_LANES*COUNT_W-1:0] arrival_seq,
    output wire [        `ICK_FAB_LANES-1:0] arrival_eop,
    output wire [ `ICK_FAB_LANES*DATA_W-1:0] arrival_data,
    output wire [        `ICK_FAB_LANES-1:0] credit_in_valid,
    output wire [ `ICK_FAB_LANES*NODE_W-1:0] credit_in_src,
    output wire [`ICK_FAB_LANES*COUNT_W-1:0] credit_in_limit,
    output wire [`ICK_FAB_LANES*COUNT_W-1:0] credit_in_base,
    output wire [        `ICK_FAB_LANES-1:0] credit_in_ack,
    output wire [        `ICK_FAB_LANES-1:0] credit_in_resync,
    output wire                              status_in_valid,
    output wire [                NODE_W-1:0] status_in_src,
    output wire [               COUNT_W-1:0] status_in_number,
    output wire [               COUNT_W-1:0] status_in_sent,
    output wire [             BACKLOG_W-1:0] status_in_backlog,
    output wire                              status_in_init,
    output wire [             NUM_LINKS-1:0] link_received,
    output wire [             NUM_LINKS-1:0] link_check_error,
    output wire [             NUM_LINKS-1:0] link_header_error
);

  localparam LANES = `ICK_FAB_LANES;
  localparam TYPE_W = `ICK_FAB_TYPE_W;
  localparam SOURCE_LSB = TYPE_W;
  localparam DEST_LSB = TYPE_W + NODE_W;
  localparam ENTRY_W = TYPE_W + NODE_W + BODY_W;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_PTR_W = 2;
  localparam FIFO_COUNT_W = 3;

  integer link;
  integer other;

  // ===========================================================================
  // Header checks on entry
  // ===========================================================================
  // Words are checked as they are taken, so a dropped word never holds a
  // FIFO entry. A check error hides the header errors of the same word.
  reg  [NUM_LINKS-1:0] take;
  reg  [NUM_LINKS-1:0] check_error;
  reg  [NUM_LINKS-1:0] header_error;
  reg  [NUM_LINKS-1:0] store;
  reg  [  ENTRY_W-1:0] word_entry  [0:NUM_LINKS-1];
  reg  [   TYPE_W-1:0] word_type;
  reg  [   NODE_W-1:0] word_source;
  reg  [   NODE_W-1:0] word_dest;
  wire [NUM_LINKS-1:0] fifo_ready;

  always @* begin
    for (link = 0; link < NUM_LINKS; link = link + 1) begin
      word_type = s_link_word[link*LINK_W+`ICK_FAB_HDR_TYPE+:TYPE_W];
      word_source = s_link_word[link*LINK_W+SOURCE_LSB+:NODE_W];
      word_dest = s_link_word[link*LINK_W+DEST_LSB+:NODE_W];
      word_entry[link] = {s_link_word[link*LINK_W+HEADER_W+:BODY_W], word_source, word_type};
      take[link] = s_link_valid[link] && fifo_ready[link];
      check_error[link] = take[link] && node_active && s_link_error[link];
      header_error[link] = take[link] && node_active && !s_link_error[link] &&
          ((word_type == `ICK_FAB_TYPE_NONE) || (word_dest != cfg_node_id) ||
           (word_source == cfg_node_id));
      store[link] = take[link] && node_active && !s_link_error[link] && !header_error[link];
    end
  end

  // ===========================================================================
  // Link FIFOs
  // ===========================================================================
  // Ready is high while the FIFO has a free entry at the start of the cycle,
  // and the FIFOs are emptied while the node is not active.
  reg [NUM_LINKS-1:0] pop;
  wire [NUM_LINKS-1:0] head_valid;
  wire [NUM_LINKS*ENTRY_W-1:0] head_entry;

  genvar fifo;
  generate
    for (fifo = 0; fifo < NUM_LINKS; fifo = fifo + 1) begin : g_fifo
      reg [     ENTRY_W-1:0] entry_reg  [0:FIFO_DEPTH-1];
      reg [  FIFO_PTR_W-1:0] head_reg;
      reg [  FIFO_PTR_W-1:0] tail_reg;
      reg [FIFO_COUNT_W-1:0] count_reg;
      reg                    ready_reg;
      reg [FIFO_COUNT_W-1:0] count_next;

      always @* begin
        count_next = count_reg;
        if (pop[fifo]) count_next = count_next - 1'b1;
        if (store[fifo]) count_next = count_next + 1'b1;
      end

      always @(posedge clk) begin
        if (!rst_n || !node_active) begin
          head_reg  <= {FIFO_PTR_W{1'b0}};
          tail_reg  <= {FIFO_PTR_W{1'b0}};
          count_reg <= {FIFO_COUNT_W{1'b0}};
          ready_reg <= rst_n;
        end else begin
          if (pop[fifo]) head_reg <= head_reg + 1'b1;
          if (store[fifo]) tail_reg <= tail_reg + 1'b1;
          count_reg <= count_next;
          ready_reg <= (count_next < FIFO_DEPTH);
        end
      end

      always @(posedge clk) begin
        if (store[fifo]) entry_reg[tail_reg] <= word_entry[fifo];
      end

      assign head_valid[fifo] = (count_reg != {FIFO_COUNT_W{1'b0}});
      assign head_entry[fifo*ENTRY_W+:ENTRY_W] = entry_reg[head_reg];
      assign fifo_ready[fifo] = ready_reg;
    end
  endgenerate

  assign s_link_ready = fifo_ready;

  // ===========================================================================
  // Heads by kind
  // ===========================================================================
  reg [NUM_LINKS-1:0] head_data;
  reg [NUM_LINKS-1:0] head_credit;
  reg [NUM_LINKS-1:0] head_status;
  reg [   TYPE_W-1:0] head_type;

  always @* begin
    for (link = 0; link < NUM_LINKS; link = link + 1) begin
      head_type = head_entry[link*ENTRY_W+:TYPE_W];
      head_data[link] = head_valid[link] && (head_type == `ICK_FAB_TYPE_DATA);
      head_credit[link] = head_valid[link] && (head_type == `ICK_FAB_TYPE_CREDIT);
      head_status[link] = head_valid[link] && (head_type == `ICK_FAB_TYPE_STATUS);
    end
  end

  // ===========================================================================
  // Round-robin picks
  // ===========================================================================
  // Each pointer orders the links from itself. Data takes the first two data
  // heads and moves past the second. Control takes the first two control heads
  // with at most one STATUS and moves past the first only, so a STATUS that
  // was passed over leads the order within a few cycles.
  reg  [LINK_ID_W-1:0] data_pointer_reg;
  reg  [LINK_ID_W-1:0] control_pointer_reg;
  reg  [LINK_ID_W-1:0] data_distance       [0:NUM_LINKS-1];
  reg  [LINK_ID_W-1:0] control_distance    [0:NUM_LINKS-1];
  reg  [NUM_LINKS-1:0] status_behind;
  reg  [NUM_LINKS-1:0] control_candidate;
  reg  [          1:0] data_ahead;
  reg  [          1:0] control_ahead;
  reg  [NUM_LINKS-1:0] data_first;
  reg  [NUM_LINKS-1:0] data_second;
  reg  [NUM_LINKS-1:0] control_first;
  reg  [NUM_LINKS-1:0] control_second;
  wire                 data_open;

  always @* begin
    for (link = 0; link < NUM_LINKS; link = link + 1) begin
      data_distance[link] = link[LINK_ID_W-1:0] - data_pointer_reg;
      control_distance[link] = link[LINK_ID_W-1:0] - control_pointer_reg;
      if (link[LINK_ID_W-1:0] < data_pointer_reg) begin
        data_distance[link] = data_distance[link] + NUM_LINKS[LINK_ID_W-1:0];
      end
      if (link[LINK_ID_W-1:0] < control_pointer_reg) begin
        control_distance[link] = control_distance[link] + NUM_LINKS[LINK_ID_W-1:0];
      end
    end

    // A STATUS behind an earlier STATUS is passed over
    for (link = 0; link < NUM_LINKS; link = link + 1) begin
      status_behind[link] = 1'b0;
      for (other = 0; other < NUM_LINKS; other = other + 1) begin
        if (head_status[other] && (control_distance[other] < control_distance[link])) begin
          status_behind[link] = 1'b1;
        end
      end
      control_candidate[link] = head_credit[link] || (head_status[link] && !status_behind[link]);
    end

    // Candidates ahead of each link, counted up to two
    for (link = 0; link < NUM_LINKS; link = link + 1) begin
      data_ahead    = 2'd0;
      control_ahead = 2'd0;
      for (other = 0; other < NUM_LINKS; other = other + 1) begin
        if (head_data[other] && (data_distance[other] < data_distance[link]) &&
            (data_ahead != 2'd2)) begin
          data_ahead = data_ahead + 1'b1;
        end
        if (control_candidate[other] && (control_distance[other] < control_distance[link]) &&
            (control_ahead != 2'd2)) begin
          control_ahead = control_ahead + 1'b1;
        end
      end
      data_first[link] = node_active && data_open && head_data[link] && (data_ahead == 2'd0);
      data_second[link] = node_active && data_open && head_data[link] && (data_ahead == 2'd1);
      control_first[link] = node_active && control_candidate[link] && (control_ahead == 2'd0);
      control_second[link] = node_active && control_candidate[link] && (control_ahead == 2'd1);
    end
  end

  always @* begin
    pop = data_first | data_second | control_first | control_second;
  end

  // Credits fill credit lane 0 first
  wire first_is_status = |(control_first & head_status);
  wire first_is_credit = |(control_first & head_credit);
  wire [NUM_LINKS-1:0] credit_zero =
      (control_first & head_credit) | (control_second & head_credit & {NUM_LINKS{first_is_status}});
  wire [NUM_LINKS-1:0] credit_one = control_second & head_credit & {NUM_LINKS{first_is_credit}};
  wire [NUM_LINKS-1:0] status_one = (control_first | control_second) & head_status;

  // ===========================================================================
  // Pointers
  // ===========================================================================
  reg [LINK_ID_W-1:0] data_pointer_next;
  reg [LINK_ID_W-1:0] control_pointer_next;
  reg [LINK_ID_W-1:0] link_after;

  always @* begin
    data_pointer_next    = data_pointer_reg;
    control_pointer_next = control_pointer_reg;
    for (link = 0; link < NUM_LINKS; link = link + 1) begin
      link_after = (link == NUM_LINKS - 1) ? {LINK_ID_W{1'b0}} : link[LINK_ID_W-1:0] + 1'b1;
      if (data_second[link] || (data_first[link] && !(|data_second))) begin
        data_pointer_next = link_after;
      end
      if (control_first[link]) control_pointer_next = link_after;
    end
  end

  // ===========================================================================
  // Selected heads
  // ===========================================================================
  reg [ENTRY_W-1:0] pick_entry[0:4];
  reg [NUM_LINKS-1:0] pick_select;
  integer pick;

  localparam PICK_DATA_ZERO = 0;
  localparam PICK_DATA_ONE = 1;
  localparam PICK_CREDIT_ZERO = 2;
  localparam PICK_CREDIT_ONE = 3;
  localparam PICK_STATUS = 4;

  always @* begin
    for (pick = 0; pick < 5; pick = pick + 1) begin
      case (pick)
        PICK_DATA_ZERO:   pick_select = data_first;
        PICK_DATA_ONE:    pick_select = data_second;
        PICK_CREDIT_ZERO: pick_select = credit_zero;
        PICK_CREDIT_ONE:  pick_select = credit_one;
        default:          pick_select = status_one;
      endcase
      pick_entry[pick] = {ENTRY_W{1'b0}};
      for (link = 0; link < NUM_LINKS; link = link + 1) begin
        pick_entry[pick] = pick_entry[pick] |
            ({ENTRY_W{pick_select[link]}} & head_entry[link*ENTRY_W+:ENTRY_W]);
      end
    end
  end

  // ===========================================================================
  // Output registers
  // ===========================================================================
  // The data lanes hold their cells until arrival_ready. CREDIT and STATUS
  // outputs are taken every cycle.
  reg [    LANES-1:0] arrival_valid_reg;
  reg [    LANES-1:0] credit_valid_reg;
  reg                 status_valid_reg;
  reg [  ENTRY_W-1:0] arrival_entry_reg [0:LANES-1];
  reg [  ENTRY_W-1:0] credit_entry_reg  [0:LANES-1];
  reg [  ENTRY_W-1:0] status_entry_reg;
  reg [NUM_LINKS-1:0] received_reg;
  reg [NUM_LINKS-1:0] check_error_reg;
  reg [NUM_LINKS-1:0] header_error_reg;

  assign data_open = !(|arrival_valid_reg) || arrival_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      data_pointer_reg    <= {LINK_ID_W{1'b0}};
      control_pointer_reg <= {LINK_ID_W{1'b0}};
      arrival_valid_reg   <= {LANES{1'b0}};
      credit_valid_reg    <= {LANES{1'b0}};
      status_valid_reg    <= 1'b0;
      received_reg        <= {NUM_LINKS{1'b0}};
      check_error_reg     <= {NUM_LINKS{1'b0}};
      header_error_reg    <= {NUM_LINKS{1'b0}};
    end else begin
      data_pointer_reg    <= data_pointer_next;
      control_pointer_reg <= control_pointer_next;
      if (data_open) arrival_valid_reg <= {|data_second, |data_first};
      credit_valid_reg <= {|credit_one, |credit_zero};
      status_valid_reg <= |status_one;
      received_reg     <= take;
      check_error_reg  <= check_error;
      header_error_reg <= header_error;
    end
  end

  always @(posedge clk) begin
    if (data_open) begin
      arrival_entry_reg[0] <= pick_entry[PICK_DATA_ZERO];
      arrival_entry_reg[1] <= pick_entry[PICK_DATA_ONE];
    end
    credit_entry_reg[0] <= pick_entry[PICK_CREDIT_ZERO];
    credit_entry_reg[1] <= pick_entry[PICK_CREDIT_ONE];
    status_entry_reg    <= pick_entry[PICK_STATUS];
  end

  // ===========================================================================
  // Output fields
  // ===========================================================================
  localparam BODY_LSB = TYPE_W + NODE_W;

  genvar out_lane;
  generate
    for (out_lane = 0; out_lane < LANES; out_lane = out_lane + 1) begin : g_lane
      wire [ENTRY_W-1:0] arrival_entry = arrival_entry_reg[out_lane];
      wire [ENTRY_W-1:0] credit_entry = credit_entry_reg[out_lane];

      assign arrival_src[out_lane*NODE_W+:NODE_W] = arrival_entry[TYPE_W+:NODE_W];
      assign arrival_seq[out_lane*COUNT_W+:COUNT_W] =
          arrival_entry[BODY_LSB+`ICK_FAB_DATA_SEQ+:COUNT_W];
      assign arrival_eop[out_lane] = arrival_entry[BODY_LSB+`ICK_FAB_DATA_EOP];
      assign arrival_data[out_lane*DATA_W+:DATA_W] =
          arrival_entry[BODY_LSB+`ICK_FAB_DATA_PAYLOAD+:DATA_W];

      assign credit_in_src[out_lane*NODE_W+:NODE_W] = credit_entry[TYPE_W+:NODE_W];
      assign credit_in_limit[out_lane*COUNT_W+:COUNT_W] =
          credit_entry[BODY_LSB+`ICK_FAB_CREDIT_LIMIT+:COUNT_W];
      assign credit_in_base[out_lane*COUNT_W+:COUNT_W] =
          credit_entry[BODY_LSB+`ICK_FAB_CREDIT_BASE+:COUNT_W];
      assign credit_in_ack[out_lane] = credit_entry[BODY_LSB+`ICK_FAB_CREDIT_ACK];
      assign credit_in_resync[out_lane] = credit_entry[BODY_LSB+`ICK_FAB_CREDIT_RESYNC];
    end
  endgenerate

  assign arrival_valid     = arrival_valid_reg;
  assign credit_in_valid   = credit_valid_reg;
  assign status_in_valid   = status_valid_reg;
  assign status_in_src     = status_entry_reg[TYPE_W+:NODE_W];
  assign status_in_number  = status_entry_reg[BODY_LSB+`ICK_FAB_STATUS_NUMBER+:COUNT_W];
  assign status_in_sent    = status_entry_reg[BODY_LSB+`ICK_FAB_STATUS_SENT+:COUNT_W];
  assign status_in_backlog = status_entry_reg[BODY_LSB+`ICK_FAB_STATUS_BACKLOG+:BACKLOG_W];
  assign status_in_init    = status_entry_reg[BODY_LSB+`ICK_FAB_STATUS_INIT];
  assign link_received     = received_reg;
  assign link_check_error  = check_error_reg;
  assign link_header_error = header_error_reg;

endmodule
