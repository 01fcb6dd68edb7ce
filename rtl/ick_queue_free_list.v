// =============================================================================
// ick_queue_free_list.v : free descriptor list of one pool
// =============================================================================
`include "ick_defs.vh"

module ick_queue_free_list #(
    `include "ick_params.vh"
) (
    input  wire                         clk,
    input  wire                         rst_n,
    output wire                         init_done,
    input  wire [       `ICK_LANES-1:0] push_valid,
    input  wire [`ICK_LANES*DESC_W-1:0] push_desc,
    input  wire                         pop,
    output wire [           DESC_W-1:0] pop_desc,
    output wire                         avail,
    output wire [             DESC_W:0] free_count
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam BANK_DEPTH = DESC_PER_POOL / 2;
  localparam BANK_ADDR_W = DESC_W - 1;
  localparam TAIL_DESCS = 2 * NUM_QUEUES;
  localparam FREE_DESCS = DESC_PER_POOL - TAIL_DESCS;
  localparam PREFETCH_DEPTH = 4;
  localparam PREFETCH_W = 2;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  reg init_done_reg;
  reg [BANK_ADDR_W-1:0] sweep_addr_reg;
  reg [DESC_W-1:0] wr_pos_reg;
  reg [DESC_W-1:0] rd_pos_reg;
  reg [DESC_W:0] list_count_reg;
  reg [DESC_W:0] free_count_reg;
  reg fetch_pending_reg;
  reg fetch_bank_reg;
  reg [DESC_W-1:0] prefetch_reg[0:PREFETCH_DEPTH-1];
  reg [PREFETCH_W-1:0] prefetch_head_reg;
  reg [PREFETCH_W-1:0] prefetch_tail_reg;
  reg [PREFETCH_W:0] prefetch_count_reg;

  wire [DESC_W-1:0] bank_rd_data[0:1];

  // ---------------------------------------------------------------------------
  // Pushes
  // ---------------------------------------------------------------------------
  wire push_any = |push_valid;
  wire push_both = &push_valid;
  wire [DESC_W-1:0] push_first = push_valid[0] ? push_desc[0+:DESC_W] : push_desc[DESC_W+:DESC_W];
  wire [DESC_W-1:0] push_second = push_desc[DESC_W+:DESC_W];
  wire [DESC_W-1:0] wr_pos_second = wr_pos_reg + 1'b1;
  wire [1:0] push_count = {1'b0, push_valid[0]} + {1'b0, push_valid[1]};

  // ---------------------------------------------------------------------------
  // Prefetch reads
  // ---------------------------------------------------------------------------
  wire [    PREFETCH_W:0] prefetch_claimed = prefetch_count_reg + {{PREFETCH_W{1'b0}}, fetch_pending_reg};
  wire                    fetch = init_done_reg && (list_count_reg != {(DESC_W + 1) {1'b0}}) &&
      (prefetch_claimed < PREFETCH_DEPTH[PREFETCH_W:0]);
  wire [DESC_W-1:0] fetch_data = bank_rd_data[fetch_bank_reg];

  // ---------------------------------------------------------------------------
  // Sweep values
  // ---------------------------------------------------------------------------
  wire sweeping = !init_done_reg;
  wire [DESC_W-1:0] sweep_even = {sweep_addr_reg, 1'b0} + TAIL_DESCS[DESC_W-1:0];
  wire [DESC_W-1:0] sweep_odd = {sweep_addr_reg, 1'b1} + TAIL_DESCS[DESC_W-1:0];

  // ---------------------------------------------------------------------------
  // List banks, even and odd positions
  // ---------------------------------------------------------------------------
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire                   first_here = push_any && (wr_pos_reg[0] == bank);
      wire                   second_here = push_both && (wr_pos_second[0] == bank);
      wire                   wr_en = sweeping || first_here || second_here;
      wire [BANK_ADDR_W-1:0] wr_addr;
      wire [     DESC_W-1:0] wr_data;

      assign wr_addr = sweeping ? sweep_addr_reg :
          first_here ? wr_pos_reg[DESC_W-1:1] : wr_pos_second[DESC_W-1:1];
      assign wr_data = sweeping ? ((bank == 0) ? sweep_even : sweep_odd) :
          first_here ? push_first : push_second;

      ick_ram_1r1w #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(DESC_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (fetch && (rd_pos_reg[0] == bank)),
          .rd_addr(rd_pos_reg[DESC_W-1:1]),
          .rd_data(bank_rd_data[bank])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Sweep and list pointers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg  <= 1'b0;
      sweep_addr_reg <= {BANK_ADDR_W{1'b0}};
      wr_pos_reg     <= FREE_DESCS[DESC_W-1:0];
      rd_pos_reg     <= {DESC_W{1'b0}};
      list_count_reg <= FREE_DESCS[DESC_W:0];
    end else begin
      if (sweeping) begin
        sweep_addr_reg <= sweep_addr_reg + 1'b1;
        if (sweep_addr_reg == BANK_DEPTH[BANK_ADDR_W-1:0] - 1'b1) init_done_reg <= 1'b1;
      end
      wr_pos_reg <= wr_pos_reg + {{(DESC_W - 2) {1'b0}}, push_count};
      rd_pos_reg <= rd_pos_reg + {{(DESC_W - 1) {1'b0}}, fetch};
      list_count_reg <= list_count_reg + {{(DESC_W - 1) {1'b0}}, push_count} -
          {{DESC_W{1'b0}}, fetch};
    end
  end

  // ---------------------------------------------------------------------------
  // Prefetch buffer
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_pending_reg  <= 1'b0;
      fetch_bank_reg     <= 1'b0;
      prefetch_head_reg  <= {PREFETCH_W{1'b0}};
      prefetch_tail_reg  <= {PREFETCH_W{1'b0}};
      prefetch_count_reg <= {(PREFETCH_W + 1) {1'b0}};
    end else begin
      fetch_pending_reg <= fetch;
      if (fetch) fetch_bank_reg <= rd_pos_reg[0];
      if (fetch_pending_reg) prefetch_tail_reg <= prefetch_tail_reg + 1'b1;
      if (pop) prefetch_head_reg <= prefetch_head_reg + 1'b1;
      prefetch_count_reg <= prefetch_count_reg + {{PREFETCH_W{1'b0}}, fetch_pending_reg} -
          {{PREFETCH_W{1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (fetch_pending_reg) prefetch_reg[prefetch_tail_reg] <= fetch_data;
  end

  // ---------------------------------------------------------------------------
  // Free count
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) free_count_reg <= FREE_DESCS[DESC_W:0];
    else
      free_count_reg <= free_count_reg + {{(DESC_W - 1) {1'b0}}, push_count} -
          {{DESC_W{1'b0}}, pop};
  end

  assign init_done  = init_done_reg;
  assign pop_desc   = prefetch_reg[prefetch_head_reg];
  assign avail      = (prefetch_count_reg != {(PREFETCH_W + 1) {1'b0}});
  assign free_count = free_count_reg;

endmodule
