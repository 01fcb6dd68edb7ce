// =============================================================================
// ick_queue_manager.v : descriptor pools, sub-queues and cell links
// =============================================================================
`include "ick_defs.vh"

module ick_queue_manager #(
    `include "ick_params.vh"
) (
    input  wire                          clk,
    input  wire                          rst_n,
    output wire                          init_done,
    // Descriptor appends
    input  wire [        `ICK_LANES-1:0] app_valid,
    output wire [        `ICK_LANES-1:0] app_ready,
    input  wire [`ICK_LANES*QUEUE_W-1:0] app_queue,
    input  wire [        `ICK_LANES-1:0] app_lane,
    input  wire [ `ICK_LANES*CELL_W-1:0] app_first_cell,
    input  wire [  `ICK_LANES*LEN_W-1:0] app_length,
    input  wire [ `ICK_LANES*COPY_W-1:0] app_copies,
    input  wire [        `ICK_LANES-1:0] app_charge,
    input  wire [`ICK_LANES*GROUP_W-1:0] app_group,
    input  wire [  `ICK_LANES*SEQ_W-1:0] app_seq,
    // Cell link memory
    input  wire [        `ICK_LANES-1:0] lnk_wr_valid,
    input  wire [ `ICK_LANES*CELL_W-1:0] lnk_wr_addr,
    input  wire [ `ICK_LANES*CELL_W-1:0] lnk_wr_data,
    input  wire [         NUM_BANKS-1:0] lnk_rd_en,
    input  wire [  NUM_BANKS*CELL_W-1:0] lnk_rd_addr,
    output wire [  NUM_BANKS*CELL_W-1:0] lnk_rd_data,
    // Queue heads
    output wire [        NUM_QUEUES-1:0] q_ready,
    input  wire [        `ICK_LANES-1:0] rm_valid,
    input  wire [`ICK_LANES*QUEUE_W-1:0] rm_queue,
    output wire [ `ICK_LANES*CELL_W-1:0] rm_first_cell,
    output wire [  `ICK_LANES*LEN_W-1:0] rm_length,
    output wire [ `ICK_LANES*COPY_W-1:0] rm_copies,
    output wire [        `ICK_LANES-1:0] rm_charge,
    output wire [`ICK_LANES*GROUP_W-1:0] rm_group
);

  localparam L = `ICK_LANES;
  localparam POOLS = `ICK_POOLS;
  localparam SUBQ_W = QUEUE_W + 2;

  // ---------------------------------------------------------------------------
  // Descriptor entry fields
  // ---------------------------------------------------------------------------
  localparam NEXT_LSB = 0;
  localparam SEQ_LSB = NEXT_LSB + DESC_W;
  localparam GROUP_LSB = SEQ_LSB + SEQ_W;
  localparam CHARGE_LSB = GROUP_LSB + GROUP_W;
  localparam COPY_LSB = CHARGE_LSB + 1;
  localparam LEN_LSB = COPY_LSB + COPY_W;
  localparam CELL_LSB = LEN_LSB + LEN_W;
  localparam ENTRY_W = CELL_LSB + CELL_W;

  genvar lane;
  genvar pool;

  // ---------------------------------------------------------------------------
  // Free descriptor lists
  // ---------------------------------------------------------------------------
  wire [POOLS-1:0] pool_init_done;
  wire [POOLS-1:0] pool_avail;
  wire [POOLS-1:0] pool_pop;
  wire [DESC_W-1:0] pool_pop_desc[0:POOLS-1];
  wire [DESC_W:0] pool_free_count[0:POOLS-1];
  wire [L*POOLS-1:0] pool_push_valid;

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------
  reg init_done_reg;
  reg prefer_pool_reg;
  reg [L-1:0] append_valid_reg;
  reg [L*SUBQ_W-1:0] append_subq_reg;
  reg [L*ENTRY_W-1:0] append_entry_reg;
  reg [L-1:0] removal_valid_reg;
  reg [L*SUBQ_W-1:0] removal_subq_reg;
  reg [L*DESC_W-1:0] removal_free_reg;
  reg [L*DESC_W-1:0] removal_next_reg;
  reg [L-1:0] fill_valid_reg;
  reg [L*SUBQ_W-1:0] fill_subq_reg;
  reg [L*CELL_W-1:0] rm_first_cell_reg;
  reg [L*LEN_W-1:0] rm_length_reg;
  reg [L*COPY_W-1:0] rm_copies_reg;
  reg [L-1:0] rm_charge_reg;
  reg [L*GROUP_W-1:0] rm_group_reg;

  // ---------------------------------------------------------------------------
  // Head cache interface
  // ---------------------------------------------------------------------------
  wire [L*DESC_W-1:0] app_tail;
  wire [L*ENTRY_W-1:0] rm_entry;
  wire [L*2-1:0] rm_select;
  wire [L*DESC_W-1:0] rm_desc;
  wire [L*ENTRY_W-1:0] fill_entry;
  wire [ENTRY_W-1:0] pool_rd_data[0:POOLS*L-1];

  // ===========================================================================
  // Append handshake
  // ===========================================================================
  // Port 0 takes the preferred pool when it can, port 1 the other one, so the
  // two appends of a cycle always write different pool RAMs.
  wire port0_pool = pool_avail[prefer_pool_reg] ? prefer_pool_reg : !prefer_pool_reg;
  wire [L-1:0] port_pool = {!port0_pool, port0_pool};
  wire [L-1:0] app_fire = app_valid & app_ready;

  assign app_ready[0] = init_done_reg && (|pool_avail);
  assign app_ready[1] = init_done_reg && (&pool_avail);

  generate
    for (pool = 0; pool < POOLS; pool = pool + 1) begin : g_pop
      assign pool_pop[pool] = (app_fire[0] && (port_pool[0] == pool)) ||
          (app_fire[1] && (port_pool[1] == pool));
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg    <= 1'b0;
      prefer_pool_reg  <= 1'b0;
      append_valid_reg <= {L{1'b0}};
    end else begin
      if ((&pool_init_done) && (&pool_avail)) init_done_reg <= 1'b1;
      prefer_pool_reg  <= (pool_free_count[1] > pool_free_count[0]);
      append_valid_reg <= app_fire;
    end
  end

  generate
    for (lane = 0; lane < L; lane = lane + 1) begin : g_append
      always @(posedge clk) begin
        if (app_fire[lane]) begin
          append_subq_reg[lane*SUBQ_W+:SUBQ_W] <= {
            app_queue[lane*QUEUE_W+:QUEUE_W], app_lane[lane], port_pool[lane]
          };
          append_entry_reg[lane*ENTRY_W+:ENTRY_W] <= {
            app_first_cell[lane*CELL_W+:CELL_W],
            app_length[lane*LEN_W+:LEN_W],
            app_copies[lane*COPY_W+:COPY_W],
            app_charge[lane],
            app_group[lane*GROUP_W+:GROUP_W],
            app_seq[lane*SEQ_W+:SEQ_W],
            pool_pop_desc[port_pool[lane]]
          };
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Removal pipeline
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      removal_valid_reg <= {L{1'b0}};
      fill_valid_reg    <= {L{1'b0}};
    end else begin
      removal_valid_reg <= rm_valid;
      fill_valid_reg    <= removal_valid_reg;
    end
  end

  generate
    for (lane = 0; lane < L; lane = lane + 1) begin : g_removal
      wire [ENTRY_W-1:0] head = rm_entry[lane*ENTRY_W+:ENTRY_W];

      always @(posedge clk) begin
        if (rm_valid[lane]) begin
          removal_subq_reg[lane*SUBQ_W+:SUBQ_W] <= {
            rm_queue[lane*QUEUE_W+:QUEUE_W], rm_select[lane*2+:2]
          };
          removal_free_reg[lane*DESC_W+:DESC_W] <= rm_desc[lane*DESC_W+:DESC_W];
          removal_next_reg[lane*DESC_W+:DESC_W] <= head[NEXT_LSB+:DESC_W];
          rm_first_cell_reg[lane*CELL_W+:CELL_W] <= head[CELL_LSB+:CELL_W];
          rm_length_reg[lane*LEN_W+:LEN_W] <= head[LEN_LSB+:LEN_W];
          rm_copies_reg[lane*COPY_W+:COPY_W] <= head[COPY_LSB+:COPY_W];
          rm_charge_reg[lane] <= head[CHARGE_LSB];
          rm_group_reg[lane*GROUP_W+:GROUP_W] <= head[GROUP_LSB+:GROUP_W];
        end
        if (removal_valid_reg[lane])
          fill_subq_reg[lane*SUBQ_W+:SUBQ_W] <= removal_subq_reg[lane*SUBQ_W+:SUBQ_W];
      end

      assign fill_entry[lane*ENTRY_W+:ENTRY_W] =
          fill_subq_reg[lane*SUBQ_W] ? pool_rd_data[L+lane] : pool_rd_data[lane];
    end
  endgenerate

  // ===========================================================================
  // Descriptor pools
  // ===========================================================================
  // Each pool RAM is held twice and written by the pool's append port, so that
  // removal port k reads copy k and both removals of a cycle can hit one pool.
  generate
    for (pool = 0; pool < POOLS; pool = pool + 1) begin : g_pool
      wire append_lane0 = append_valid_reg[0] && (append_subq_reg[0] == pool);
      wire append_lane1 = append_valid_reg[1] && (append_subq_reg[SUBQ_W] == pool);
      wire wr_en = append_lane0 || append_lane1;
      wire [DESC_W-1:0] wr_addr = append_lane0 ? app_tail[0+:DESC_W] : app_tail[DESC_W+:DESC_W];
      wire [ENTRY_W-1:0]  wr_data = append_lane0 ? append_entry_reg[0+:ENTRY_W] :
          append_entry_reg[ENTRY_W+:ENTRY_W];

      for (lane = 0; lane < L; lane = lane + 1) begin : g_copy
        assign pool_push_valid[pool*L+lane] = removal_valid_reg[lane] &&
            (removal_subq_reg[lane*SUBQ_W] == pool);

        ick_ram_1r1w #(
            .DEPTH(DESC_PER_POOL),
            .WIDTH(ENTRY_W)
        ) u_ram (
            .clk    (clk),
            .wr_en  (wr_en),
            .wr_addr(wr_addr),
            .wr_data(wr_data),
            .rd_en  (pool_push_valid[pool*L+lane]),
            .rd_addr(removal_next_reg[lane*DESC_W+:DESC_W]),
            .rd_data(pool_rd_data[pool*L+lane])
        );
      end

      ick_queue_free_list #(
          .NUM_PORTS    (NUM_PORTS),
          .NUM_CLASSES  (NUM_CLASSES),
          .NUM_CELLS    (NUM_CELLS),
          .MAX_PKT_CELLS(MAX_PKT_CELLS),
          .DESC_PER_POOL(DESC_PER_POOL)
      ) u_free_list (
          .clk       (clk),
          .rst_n     (rst_n),
          .init_done (pool_init_done[pool]),
          .push_valid(pool_push_valid[pool*L+:L]),
          .push_desc (removal_free_reg),
          .pop       (pool_pop[pool]),
          .pop_desc  (pool_pop_desc[pool]),
          .avail     (pool_avail[pool]),
          .free_count(pool_free_count[pool])
      );
    end
  endgenerate

  // ===========================================================================
  // Sub-queues and head caches
  // ===========================================================================
  ick_queue_heads #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) u_heads (
      .clk       (clk),
      .rst_n     (rst_n),
      .app_en    (append_valid_reg),
      .app_subq  (append_subq_reg),
      .app_entry (append_entry_reg),
      .app_tail  (app_tail),
      .q_ready   (q_ready),
      .rm_valid  (rm_valid),
      .rm_queue  (rm_queue),
      .rm_entry  (rm_entry),
      .rm_select (rm_select),
      .rm_desc   (rm_desc),
      .fill_valid(fill_valid_reg),
      .fill_subq (fill_subq_reg),
      .fill_entry(fill_entry)
  );

  // ===========================================================================
  // Cell link memory
  // ===========================================================================
  ick_queue_link_mem #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) u_link_mem (
      .clk         (clk),
      .rst_n       (rst_n),
      .lnk_wr_valid(lnk_wr_valid),
      .lnk_wr_addr (lnk_wr_addr),
      .lnk_wr_data (lnk_wr_data),
      .lnk_rd_en   (lnk_rd_en),
      .lnk_rd_addr (lnk_rd_addr),
      .lnk_rd_data (lnk_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign init_done     = init_done_reg;
  assign rm_first_cell = rm_first_cell_reg;
  assign rm_length     = rm_length_reg;
  assign rm_copies     = rm_copies_reg;
  assign rm_charge     = rm_charge_reg;
  assign rm_group      = rm_group_reg;

endmodule
