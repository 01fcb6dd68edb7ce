// =============================================================================
// ick_egress_walk_checker.sv : egress cell walks against removed descriptors
// =============================================================================
`include "ick_defs.vh"

module ick_egress_walk_checker #(
    `include "ick_params.vh"
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire [        `ICK_LANES-1:0] rm_valid,
    input wire [`ICK_LANES*QUEUE_W-1:0] rm_queue,
    input wire [ `ICK_LANES*CELL_W-1:0] rm_first_cell,
    input wire [  `ICK_LANES*LEN_W-1:0] rm_length,
    input wire [ `ICK_LANES*COPY_W-1:0] rm_copies,
    input wire [        `ICK_LANES-1:0] rm_charge,
    input wire [`ICK_LANES*GROUP_W-1:0] rm_group,
    input wire [         NUM_BANKS-1:0] lnk_rd_en,
    input wire [  NUM_BANKS*CELL_W-1:0] lnk_rd_addr,
    input wire [  NUM_BANKS*CELL_W-1:0] lnk_rd_data,
    input wire [        `ICK_LANES-1:0] m_deq_valid,
    input wire [ `ICK_LANES*PORT_W-1:0] m_deq_port,
    input wire [`ICK_LANES*CLASS_W-1:0] m_deq_class,
    input wire [ `ICK_LANES*CELL_W-1:0] m_deq_cell,
    input wire [        `ICK_LANES-1:0] m_deq_sop,
    input wire [        `ICK_LANES-1:0] m_deq_eop,
    input wire [ `ICK_LANES*COPY_W-1:0] deq_copies,
    input wire [        `ICK_LANES-1:0] deq_charge,
    input wire [`ICK_LANES*GROUP_W-1:0] deq_group
);

  // ---------------------------------------------------------------------------
  // Model sizes
  // ---------------------------------------------------------------------------
  // A port holds two packets, and the model keeps a packet one cycle longer
  // than the port, until its last cell shows on the dequeue lane.
  localparam L = `ICK_LANES;
  localparam SLOTS = 3;
  localparam SLOT_W = 2;
  localparam FIELD_W = COPY_W + 1 + GROUP_W + CLASS_W;
  localparam ENTRY_W = CELL_W + LEN_W + FIELD_W;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  reg                    armed = 1'b0;
  reg  [          L-1:0] removed_d1;
  reg  [    QUEUE_W-1:0] removed_queue_d1      [              L];
  reg  [  NUM_BANKS-1:0] read_d1;
  reg  [     CELL_W-1:0] read_cell_d1          [      NUM_BANKS];

  // Successor of each cell as its last link read returned it
  reg  [     CELL_W-1:0] link_seen             [      NUM_CELLS];

  // Packets of each port in removal order, and the walk of the oldest
  reg  [    ENTRY_W-1:0] packet                [NUM_PORTS*SLOTS];
  reg  [     SLOT_W-1:0] packets               [      NUM_PORTS];
  reg  [      LEN_W-1:0] sent                  [      NUM_PORTS];
  reg  [     CELL_W-1:0] next_cell             [      NUM_PORTS];

  wire                   live = armed && rst_n;

  // ---------------------------------------------------------------------------
  // Arrivals
  // ---------------------------------------------------------------------------
  // A removal on lane l in cycle t returns its descriptor on lane l in t + 1.
  reg  [  NUM_PORTS-1:0] arrival;
  reg  [NUM_PORTS*L-1:0] arrival_lane;
  reg  [    ENTRY_W-1:0] arrival_entry         [              L];

  always_comb begin
    integer i;
    integer p;
    integer queue;
    arrival      = {NUM_PORTS{1'b0}};
    arrival_lane = {(NUM_PORTS * L) {1'b0}};
    for (i = 0; i < L; i = i + 1) begin
      queue = int'(removed_queue_d1[i]);
      arrival_entry[i] = {
        rm_first_cell[i*CELL_W+:CELL_W],
        rm_length[i*LEN_W+:LEN_W],
        rm_copies[i*COPY_W+:COPY_W],
        rm_charge[i],
        rm_group[i*GROUP_W+:GROUP_W],
        CLASS_W'(queue % NUM_CLASSES)
      };
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        if (live && removed_d1[i] && queue / NUM_CLASSES == p) begin
          arrival[p] = 1'b1;
          arrival_lane[p*L+i] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Dequeues
  // ---------------------------------------------------------------------------
  reg [        L-1:0] walk_ok;
  reg [NUM_PORTS-1:0] departed;
  reg [NUM_PORTS-1:0] finished;
  reg [NUM_PORTS-1:0] overflow;

  always_comb begin
    integer i;
    integer p;
    reg [ENTRY_W-1:0] head;
    reg [CELL_W-1:0] expected;
    head     = {ENTRY_W{1'b0}};
    expected = {CELL_W{1'b0}};
    overflow = {NUM_PORTS{1'b0}};
    walk_ok  = {L{1'b1}};
    departed = {NUM_PORTS{1'b0}};
    finished = {NUM_PORTS{1'b0}};
    for (i = 0; i < L; i = i + 1) begin
      if (m_deq_valid[i]) begin
        p = int'(m_deq_port[i*PORT_W+:PORT_W]);
        head = packet[p*SLOTS];
        expected = (sent[p] == 0) ? head[ENTRY_W-1-:CELL_W] : next_cell[p];
        departed[p] = 1'b1;
        finished[p] = m_deq_eop[i];
        walk_ok[i] = packets[p] != 0 && m_deq_cell[i*CELL_W+:CELL_W] == expected &&
                     m_deq_sop[i] == (sent[p] == 0) &&
                     m_deq_eop[i] == (sent[p] + 1'b1 == head[ENTRY_W-1-CELL_W-:LEN_W]) &&
                     {deq_copies[i*COPY_W+:COPY_W], deq_charge[i], deq_group[i*GROUP_W+:GROUP_W],
                      m_deq_class[i*CLASS_W+:CLASS_W]} == head[0+:FIELD_W];
      end
    end
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      overflow[p] = arrival[p] && int'(packets[p]) - int'(departed[p] && finished[p]) == SLOTS;
    end
  end

  // ---------------------------------------------------------------------------
  // Model update
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    integer i;
    integer p;
    integer b;
    integer kept;

    if (!rst_n) armed <= 1'b1;

    removed_d1 <= live ? rm_valid : {L{1'b0}};
    for (i = 0; i < L; i = i + 1) removed_queue_d1[i] <= rm_queue[i*QUEUE_W+:QUEUE_W];
    read_d1 <= live ? lnk_rd_en : {NUM_BANKS{1'b0}};
    for (b = 0; b < NUM_BANKS; b = b + 1) read_cell_d1[b] <= lnk_rd_addr[b*CELL_W+:CELL_W];

    // Link answers, one cycle after their read
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      if (live && read_d1[b]) link_seen[read_cell_d1[b]] <= lnk_rd_data[b*CELL_W+:CELL_W];
    end

    if (!live) begin
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        packets[p] <= {SLOT_W{1'b0}};
        sent[p]    <= {LEN_W{1'b0}};
      end
    end else begin
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        kept = int'(packets[p]) - int'(departed[p] && finished[p]);

        // A finished packet leaves the head slot before an arrival is placed
        if (departed[p] && finished[p]) begin
          for (i = 0; i + 1 < SLOTS; i = i + 1) packet[p*SLOTS+i] <= packet[p*SLOTS+i+1];
        end
        for (i = 0; i < L; i = i + 1) begin
          if (arrival_lane[p*L+i] && kept < SLOTS) packet[p*SLOTS+kept] <= arrival_entry[i];
        end
        packets[p] <= SLOT_W'(kept + int'(arrival[p]));

        if (departed[p]) sent[p] <= finished[p] ? {LEN_W{1'b0}} : sent[p] + 1'b1;
      end
      for (i = 0; i < L; i = i + 1) begin
        if (m_deq_valid[i])
          next_cell[m_deq_port[i*PORT_W+:PORT_W]] <= link_seen[m_deq_cell[i*CELL_W+:CELL_W]];
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Every cell leaves on the port that removed its packet, in walk order:
  // the first cell of the descriptor, then the successor that the port's link
  // read returned, with the descriptor's fields and framing.
  a_walk_cell_0 :
  assert property (@(posedge clk) !live || !m_deq_valid[0] || walk_ok[0]);

  a_walk_cell_1 :
  assert property (@(posedge clk) !live || !m_deq_valid[1] || walk_ok[1]);

  a_walk_room :
  assert property (@(posedge clk) !live || overflow == {NUM_PORTS{1'b0}});

endmodule

bind ick_egress ick_egress_walk_checker #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_CLASSES  (NUM_CLASSES),
    .NUM_CELLS    (NUM_CELLS),
    .MAX_PKT_CELLS(MAX_PKT_CELLS),
    .DESC_PER_POOL(DESC_PER_POOL)
) u_walk_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .rm_valid     (rm_valid),
    .rm_queue     (rm_queue),
    .rm_first_cell(rm_first_cell),
    .rm_length    (rm_length),
    .rm_copies    (rm_copies),
    .rm_charge    (rm_charge),
    .rm_group     (rm_group),
    .lnk_rd_en    (lnk_rd_en),
    .lnk_rd_addr  (lnk_rd_addr),
    .lnk_rd_data  (lnk_rd_data),
    .m_deq_valid  (m_deq_valid),
    .m_deq_port   (m_deq_port),
    .m_deq_class  (m_deq_class),
    .m_deq_cell   (m_deq_cell),
    .m_deq_sop    (m_deq_sop),
    .m_deq_eop    (m_deq_eop),
    .deq_copies   (deq_copies),
    .deq_charge   (deq_charge),
    .deq_group    (deq_group)
);
