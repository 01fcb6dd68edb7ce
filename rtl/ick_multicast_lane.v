// =============================================================================
// ick_multicast_lane.v : completion record queue of one grant lane
// =============================================================================
`include "ick_defs.vh"

module ick_multicast_lane #(
    `include "ick_params.vh"
) (
    input wire clk,
    input wire rst_n,

    // Completion records
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [         CELL_W-1:0] s_first_cell,
    input  wire [          LEN_W-1:0] s_length,
    input  wire [      NUM_PORTS-1:0] s_dest,
    input  wire [        CLASS_W-1:0] s_class,
    input  wire [NUM_PORTS*SEQ_W-1:0] s_seq,
    input  wire                       s_charge,
    input  wire [        GROUP_W-1:0] s_group,
    input  wire [         COPY_W-1:0] s_copies,

    // Candidate appends
    output wire               offer_a,
    output wire               offer_b,
    input  wire [        1:0] take,
    output wire [QUEUE_W-1:0] a_queue,
    output wire [  SEQ_W-1:0] a_seq,
    output wire [ CELL_W-1:0] a_first_cell,
    output wire [  LEN_W-1:0] a_length,
    output wire [ COPY_W-1:0] a_copies,
    output wire               a_charge,
    output wire [GROUP_W-1:0] a_group,
    output wire [QUEUE_W-1:0] b_queue,
    output wire [  SEQ_W-1:0] b_seq,
    output wire [ CELL_W-1:0] b_first_cell,
    output wire [  LEN_W-1:0] b_length,
    output wire [ COPY_W-1:0] b_copies,
    output wire               b_charge,
    output wire [GROUP_W-1:0] b_group
);

  // ---------------------------------------------------------------------------
  // Record layout
  // ---------------------------------------------------------------------------
  localparam DEPTH = 2;
  localparam COUNT_BITS = 2;

  localparam F_REST = 0;
  localparam F_SECOND = F_REST + NUM_PORTS;
  localparam F_FIRST = F_SECOND + NUM_PORTS;
  localparam F_CELL = F_FIRST + NUM_PORTS;
  localparam F_LEN = F_CELL + CELL_W;
  localparam F_CLASS = F_LEN + LEN_W;
  localparam F_SEQ = F_CLASS + CLASS_W;
  localparam F_CHARGE = F_SEQ + NUM_PORTS * SEQ_W;
  localparam F_GROUP = F_CHARGE + 1;
  localparam F_COPIES = F_GROUP + GROUP_W;
  localparam ENTRY_W = F_COPIES + COPY_W;

  localparam [QUEUE_W-1:0] CLASSES = NUM_CLASSES;

  localparam [1:0] TAKE_ONE = 2'd1;
  localparam [1:0] TAKE_TWO = 2'd2;

  // ---------------------------------------------------------------------------
  // Bit helpers
  // ---------------------------------------------------------------------------
  function automatic [NUM_PORTS-1:0] lowest_bit;
    input [NUM_PORTS-1:0] bits;
    begin
      lowest_bit = bits & (~bits + {{(NUM_PORTS - 1) {1'b0}}, 1'b1});
    end
  endfunction

  function automatic [PORT_W-1:0] port_index;
    input [NUM_PORTS-1:0] onehot;
    integer p;
    begin
      port_index = {PORT_W{1'b0}};
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        if (onehot[p]) port_index = port_index | p[PORT_W-1:0];
      end
    end
  endfunction

  function automatic [SEQ_W-1:0] seq_slice;
    input [NUM_PORTS*SEQ_W-1:0] seqs;
    input [NUM_PORTS-1:0] onehot;
    integer p;
    begin
      seq_slice = {SEQ_W{1'b0}};
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        seq_slice = seq_slice | (seqs[p*SEQ_W+:SEQ_W] & {SEQ_W{onehot[p]}});
      end
    end
  endfunction

  function automatic [QUEUE_W-1:0] queue_of;
    input [PORT_W-1:0] port;
    input [CLASS_W-1:0] class_code;
    reg [QUEUE_W-1:0] port_ext;
    reg [QUEUE_W-1:0] class_ext;
    begin
      port_ext  = {{(QUEUE_W - PORT_W) {1'b0}}, port};
      class_ext = {{(QUEUE_W - CLASS_W) {1'b0}}, class_code};
      queue_of  = port_ext * CLASSES + class_ext;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Incoming record, destinations split into the first two and the rest
  // ---------------------------------------------------------------------------
  wire [NUM_PORTS-1:0] in_first = lowest_bit(s_dest);
  wire [NUM_PORTS-1:0] in_after_first = s_dest & ~in_first;
  wire [NUM_PORTS-1:0] in_second = lowest_bit(in_after_first);
  wire [NUM_PORTS-1:0] in_rest = in_after_first & ~in_second;

  wire [ENTRY_W-1:0] in_entry = {
    s_copies,
    s_group,
    s_charge,
    s_seq,
    s_class,
    s_length,
    s_first_cell,
    in_first,
    in_second,
    in_rest
  };

  // ---------------------------------------------------------------------------
  // Record queue, entry 0 is the record being expanded
  // ---------------------------------------------------------------------------
  reg [ENTRY_W-1:0] entry_reg[0:DEPTH-1];
  reg [ENTRY_W-1:0] entry_next[0:DEPTH-1];
  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH-1:0] valid_next;
  reg ready_reg;

  wire [ENTRY_W-1:0] head = entry_reg[0];
  wire [ENTRY_W-1:0] next_record = entry_reg[1];

  wire [NUM_PORTS-1:0] head_first = head[F_FIRST+:NUM_PORTS];
  wire [NUM_PORTS-1:0] head_second = head[F_SECOND+:NUM_PORTS];
  wire [NUM_PORTS-1:0] head_rest = head[F_REST+:NUM_PORTS];
  wire head_multi = |head_second;
  wire head_more = |head_rest;
  wire [NUM_PORTS-1:0] next_first = next_record[F_FIRST+:NUM_PORTS];
  wire next_unicast = ~|next_record[F_SECOND+:NUM_PORTS];

  // ---------------------------------------------------------------------------
  // Candidates
  // ---------------------------------------------------------------------------
  // With one destination left on the head, the second candidate is the next
  // record when that one is unicast. It enters the append buffer behind the
  // head's last append, so the lane's order per queue holds.
  wire [ENTRY_W-1:0] b_entry = head_multi ? head : next_record;
  wire [NUM_PORTS-1:0] b_onehot = head_multi ? head_second : next_first;

  assign offer_a = valid_reg[0];
  assign offer_b = valid_reg[0] & (head_multi | (valid_reg[1] & next_unicast));

  assign a_queue = queue_of(port_index(head_first), head[F_CLASS+:CLASS_W]);
  assign a_seq = seq_slice(head[F_SEQ+:NUM_PORTS*SEQ_W], head_first);
  assign a_first_cell = head[F_CELL+:CELL_W];
  assign a_length = head[F_LEN+:LEN_W];
  assign a_copies = head[F_COPIES+:COPY_W];
  assign a_charge = head[F_CHARGE];
  assign a_group = head[F_GROUP+:GROUP_W];

  assign b_queue = queue_of(port_index(b_onehot), b_entry[F_CLASS+:CLASS_W]);
  assign b_seq = seq_slice(b_entry[F_SEQ+:NUM_PORTS*SEQ_W], b_onehot);
  assign b_first_cell = b_entry[F_CELL+:CELL_W];
  assign b_length = b_entry[F_LEN+:LEN_W];
  assign b_copies = b_entry[F_COPIES+:COPY_W];
  assign b_charge = b_entry[F_CHARGE];
  assign b_group = b_entry[F_GROUP+:GROUP_W];

  // ---------------------------------------------------------------------------
  // Head update
  // ---------------------------------------------------------------------------
  wire [NUM_PORTS-1:0] rest_first = lowest_bit(head_rest);
  wire [NUM_PORTS-1:0] rest_after_first = head_rest & ~rest_first;
  wire [NUM_PORTS-1:0] rest_second = lowest_bit(rest_after_first);

  reg  [NUM_PORTS-1:0] upd_first;
  reg  [NUM_PORTS-1:0] upd_second;
  reg  [NUM_PORTS-1:0] upd_rest;
  reg  [          1:0] pop;

  always @(*) begin
    upd_first  = head_first;
    upd_second = head_second;
    upd_rest   = head_rest;
    pop        = 2'd0;
    case (take)
      TAKE_ONE: begin
        upd_first  = head_second;
        upd_second = rest_first;
        upd_rest   = rest_after_first;
        pop        = head_multi ? 2'd0 : 2'd1;
      end
      TAKE_TWO: begin
        upd_first  = rest_first;
        upd_second = rest_second;
        upd_rest   = rest_after_first & ~rest_second;
        if (!head_multi) pop = 2'd2;
        else if (!head_more) pop = 2'd1;
        else pop = 2'd0;
      end
      default: ;
    endcase
  end

  wire [   ENTRY_W-1:0] head_updated = {head[ENTRY_W-1:F_CELL], upd_first, upd_second, upd_rest};

  // ---------------------------------------------------------------------------
  // Shift, pop and push
  // ---------------------------------------------------------------------------
  wire                  push = s_valid & ready_reg;
  wire [COUNT_BITS-1:0] count = {1'b0, valid_reg[0]} + {1'b0, valid_reg[1]};
  wire [COUNT_BITS-1:0] kept = count - pop;
  wire [COUNT_BITS-1:0] count_next = kept + {{(COUNT_BITS - 1) {1'b0}}, push};

  always @(*) begin
    entry_next[0] = entry_reg[0];
    entry_next[1] = entry_reg[1];

    if (pop == 2'd0 && valid_reg[0]) entry_next[0] = head_updated;
    else if (pop == 2'd1 && valid_reg[1]) entry_next[0] = entry_reg[1];
    else if (push) entry_next[0] = in_entry;

    if (pop == 2'd0 && valid_reg[1]) entry_next[1] = entry_reg[1];
    else if (push && kept == 2'd1) entry_next[1] = in_entry;

    valid_next[0] = (count_next != 2'd0);
    valid_next[1] = (count_next == 2'd2);
  end

  always @(posedge clk) begin
    entry_reg[0] <= entry_next[0];
    entry_reg[1] <= entry_next[1];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      ready_reg <= 1'b0;
    end else begin
      valid_reg <= valid_next;
      ready_reg <= (count_next != 2'd2);
    end
  end

  assign s_ready = ready_reg;

endmodule
