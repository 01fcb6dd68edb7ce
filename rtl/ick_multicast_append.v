// =============================================================================
// ick_multicast_append.v : lane arbiter and registered append buffer
// =============================================================================
`include "ick_defs.vh"

module ick_multicast_append #(
    `include "ick_params.vh"
) (
    input wire clk,
    input wire rst_n,

    // Candidates from the lanes
    input  wire [                                              `ICK_LANES-1:0] offer_a,
    input  wire [                                              `ICK_LANES-1:0] offer_b,
    input  wire [`ICK_LANES*(QUEUE_W+CELL_W+LEN_W+COPY_W+GROUP_W+SEQ_W+2)-1:0] cand_a,
    input  wire [`ICK_LANES*(QUEUE_W+CELL_W+LEN_W+COPY_W+GROUP_W+SEQ_W+2)-1:0] cand_b,
    output reg  [                                            `ICK_LANES*2-1:0] take,

    // Append ports
    output wire [                                              `ICK_LANES-1:0] m_valid,
    input  wire [                                              `ICK_LANES-1:0] m_ready,
    output wire [`ICK_LANES*(QUEUE_W+CELL_W+LEN_W+COPY_W+GROUP_W+SEQ_W+2)-1:0] m_entry
);

  // ---------------------------------------------------------------------------
  // Buffer geometry
  // ---------------------------------------------------------------------------
  localparam APPEND_W = QUEUE_W + CELL_W + LEN_W + COPY_W + GROUP_W + SEQ_W + 2;
  localparam SLOTS = 4;
  localparam SLOT_W = 3;

  localparam [1:0] TAKE_NONE = 2'd0;
  localparam [1:0] TAKE_ONE = 2'd1;
  localparam [1:0] TAKE_TWO = 2'd2;

  reg  [APPEND_W-1:0] slot_reg                             [0:SLOTS-1];
  reg  [APPEND_W-1:0] slot_next                            [0:SLOTS-1];
  reg  [   SLOTS-1:0] slot_valid_reg;
  reg  [   SLOTS-1:0] slot_valid_next;
  reg                 turn_reg;

  // ---------------------------------------------------------------------------
  // Room, from registered occupancy only
  // ---------------------------------------------------------------------------
  wire                room_two = ~slot_valid_reg[2];
  wire                room_one = ~slot_valid_reg[3];

  // ---------------------------------------------------------------------------
  // Lane arbitration
  // ---------------------------------------------------------------------------
  reg  [APPEND_W-1:0] new_first;
  reg  [APPEND_W-1:0] new_second;
  reg  [         1:0] new_count;
  reg                 turn_next;

  wire [APPEND_W-1:0] lane0_a = cand_a[0+:APPEND_W];
  wire [APPEND_W-1:0] lane0_b = cand_b[0+:APPEND_W];
  wire [APPEND_W-1:0] lane1_a = cand_a[APPEND_W+:APPEND_W];
  wire [APPEND_W-1:0] lane1_b = cand_b[APPEND_W+:APPEND_W];
  wire                both_offer = offer_a[0] & offer_a[1];

  always @(*) begin
    take       = {TAKE_NONE, TAKE_NONE};
    new_first  = lane0_a;
    new_second = lane0_b;
    new_count  = 2'd0;
    turn_next  = turn_reg;

    if (room_two) begin
      if (both_offer) begin
        take       = {TAKE_ONE, TAKE_ONE};
        new_second = lane1_a;
        new_count  = 2'd2;
      end else if (offer_a[0]) begin
        take[1:0] = offer_b[0] ? TAKE_TWO : TAKE_ONE;
        new_count = offer_b[0] ? 2'd2 : 2'd1;
      end else if (offer_a[1]) begin
        take[3:2]  = offer_b[1] ? TAKE_TWO : TAKE_ONE;
        new_first  = lane1_a;
        new_second = lane1_b;
        new_count  = offer_b[1] ? 2'd2 : 2'd1;
      end
    end else if (room_one) begin
      // With one slot left the lanes take turns.
      if (offer_a[1] && (!offer_a[0] || turn_reg)) begin
        take[3:2] = TAKE_ONE;
        new_first = lane1_a;
        new_count = 2'd1;
        turn_next = 1'b0;
      end else if (offer_a[0]) begin
        take[1:0] = TAKE_ONE;
        new_count = 2'd1;
        turn_next = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Departures, ready[1] only counts together with ready[0]
  // ---------------------------------------------------------------------------
  wire leave_first = slot_valid_reg[0] & m_ready[0];
  wire leave_second = leave_first & slot_valid_reg[1] & m_ready[1];
  wire [1:0] leave = {leave_second, leave_first & ~leave_second};

  wire [SLOT_W-1:0] count = {2'b00, slot_valid_reg[0]} + {2'b00, slot_valid_reg[1]} +
      {2'b00, slot_valid_reg[2]} + {2'b00, slot_valid_reg[3]};
  wire [SLOT_W-1:0] kept = count - {1'b0, leave};
  wire [SLOT_W-1:0] count_next = kept + {1'b0, new_count};

  // ---------------------------------------------------------------------------
  // Shift buffer
  // ---------------------------------------------------------------------------
  // An append left on port 1 moves to port 0 when port 0 is taken alone, so
  // port 0 always holds the oldest append.
  integer i;
  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      slot_next[i] = slot_reg[i];
      if (leave == 2'd0 && slot_valid_reg[i]) slot_next[i] = slot_reg[i];
      else if (leave == 2'd1 && i < SLOTS - 1 && slot_valid_reg[(i+1)%SLOTS])
        slot_next[i] = slot_reg[(i+1)%SLOTS];
      else if (leave == 2'd2 && i < SLOTS - 2 && slot_valid_reg[(i+2)%SLOTS])
        slot_next[i] = slot_reg[(i+2)%SLOTS];
      else if (new_count != 2'd0 && kept == i[SLOT_W-1:0]) slot_next[i] = new_first;
      else if (new_count == 2'd2 && kept + 3'd1 == i[SLOT_W-1:0]) slot_next[i] = new_second;
      slot_valid_next[i] = (i < count_next);
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < SLOTS; i = i + 1) slot_reg[i] <= slot_next[i];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= {SLOTS{1'b0}};
      turn_reg       <= 1'b0;
    end else begin
      slot_valid_reg <= slot_valid_next;
      turn_reg       <= turn_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign m_valid = slot_valid_reg[1:0];
  assign m_entry = {slot_reg[1], slot_reg[0]};

endmodule
