// =============================================================================
// ick_lossless.v : ingress group counters, headroom pool and pause
// =============================================================================
`include "ick_defs.vh"

module ick_lossless #(
    `include "ick_params.vh"
) (
    input wire clk,
    input wire rst_n,

    // Active configuration
    input wire [        NUM_PRIOS-1:0] cfg_lossless,
    input wire [NUM_PRIOS*COUNT_W-1:0] cfg_group_limit,
    input wire [NUM_PRIOS*COUNT_W-1:0] cfg_headroom_limit,
    input wire [NUM_PRIOS*COUNT_W-1:0] cfg_xoff,
    input wire [NUM_PRIOS*COUNT_W-1:0] cfg_xon,
    input wire [          COUNT_W-1:0] cfg_headroom_size,
    input wire [          COUNT_W-1:0] cfg_shared_xoff_margin,
    input wire [          COUNT_W-1:0] cfg_shared_xon_margin,
    input wire [         DCOUNT_W-1:0] cfg_desc_xoff_margin,
    input wire [         DCOUNT_W-1:0] cfg_desc_xon_margin,

    // Admission, snapshot and decide stages
    input  wire [ `ICK_LANES*PRIO_W-1:0] ll_snap_prio,
    input  wire [  `ICK_LANES*LEN_W-1:0] ll_prep_length,
    input  wire [`ICK_LANES*GROUP_W-1:0] ll_prep_group,
    input  wire [        `ICK_LANES-1:0] ll_req_valid,
    input  wire [  `ICK_LANES*LEN_W-1:0] ll_req_length,
    output wire                          ll_shared_ok0,
    output wire                          ll_headroom_ok0,
    output wire [                   2:0] ll_shared_ok1,
    output wire [                   2:0] ll_headroom_ok1,
    input  wire [        `ICK_LANES-1:0] ll_commit_valid,
    input  wire [        `ICK_LANES-1:0] ll_commit_charge,

    // Release stream
    input wire [        `ICK_LANES-1:0] rel_valid,
    input wire [        `ICK_LANES-1:0] rel_last,
    input wire [        `ICK_LANES-1:0] rel_charge,
    input wire [`ICK_LANES*GROUP_W-1:0] rel_group,

    // Pool state from admission
    input wire signed [   COUNT_W:0] pool_shared_free,
    input wire        [DCOUNT_W-1:0] pool_desc_free,

    // Pause and observation
    output wire [        NUM_GROUPS-1:0] m_pause,
    output wire [NUM_GROUPS*COUNT_W-1:0] obs_group_shared,
    output wire [NUM_GROUPS*COUNT_W-1:0] obs_group_headroom,
    output wire [           COUNT_W-1:0] obs_headroom_used
);

  localparam L = `ICK_LANES;
  localparam SUM_W = COUNT_W + 2;

  genvar lane;
  genvar group;

  // ===========================================================================
  // Limit snapshot, aligned with the admission pipeline
  // ===========================================================================
  reg [L*COUNT_W-1:0] prep_group_limit_reg;
  reg [L*COUNT_W-1:0] prep_headroom_limit_reg;
  reg [L*COUNT_W-1:0] prep_headroom_size_reg;

  generate
    for (lane = 0; lane < L; lane = lane + 1) begin : g_snap
      wire [PRIO_W-1:0] prio = ll_snap_prio[lane*PRIO_W+:PRIO_W];

      always @(posedge clk) begin
        prep_group_limit_reg[lane*COUNT_W+:COUNT_W] <= cfg_group_limit[prio*COUNT_W+:COUNT_W];
        prep_headroom_limit_reg[lane*COUNT_W+:COUNT_W] <= cfg_headroom_limit[prio*COUNT_W+:COUNT_W];
        prep_headroom_size_reg[lane*COUNT_W+:COUNT_W] <= cfg_headroom_size;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Room left for each packet, lane 1 also after lane 0
  // ---------------------------------------------------------------------------
  wire [SUM_W-1:0] prep_length0 = {{(SUM_W - LEN_W) {1'b0}}, ll_prep_length[0+:LEN_W]};
  wire [SUM_W-1:0] prep_length1 = {{(SUM_W - LEN_W) {1'b0}}, ll_prep_length[LEN_W+:LEN_W]};
  wire [SUM_W-1:0] group_limit0 = {2'b00, prep_group_limit_reg[0+:COUNT_W]};
  wire [SUM_W-1:0] group_limit1 = {2'b00, prep_group_limit_reg[COUNT_W+:COUNT_W]};
  wire [SUM_W-1:0] headroom_limit0 = {2'b00, prep_headroom_limit_reg[0+:COUNT_W]};
  wire [SUM_W-1:0] headroom_limit1 = {2'b00, prep_headroom_limit_reg[COUNT_W+:COUNT_W]};
  wire [SUM_W-1:0] headroom_size0 = {2'b00, prep_headroom_size_reg[0+:COUNT_W]};
  wire [SUM_W-1:0] headroom_size1 = {2'b00, prep_headroom_size_reg[COUNT_W+:COUNT_W]};

  reg signed [SUM_W-1:0] shared_room0_reg;
  reg signed [SUM_W-1:0] shared_room1_reg;
  reg signed [SUM_W-1:0] shared_room1_after_reg;
  reg signed [SUM_W-1:0] headroom_room0_reg;
  reg signed [SUM_W-1:0] headroom_room1_reg;
  reg signed [SUM_W-1:0] headroom_room1_after_reg;
  reg signed [SUM_W-1:0] pool_room0_reg;
  reg signed [SUM_W-1:0] pool_room1_reg;
  reg signed [SUM_W-1:0] pool_room1_after_reg;

  always @(posedge clk) begin
    shared_room0_reg         <= group_limit0 - prep_length0;
    shared_room1_reg         <= group_limit1 - prep_length1;
    shared_room1_after_reg   <= group_limit1 - prep_length1 - prep_length0;
    headroom_room0_reg       <= headroom_limit0 - prep_length0;
    headroom_room1_reg       <= headroom_limit1 - prep_length1;
    headroom_room1_after_reg <= headroom_limit1 - prep_length1 - prep_length0;
    pool_room0_reg           <= headroom_size0 - prep_length0;
    pool_room1_reg           <= headroom_size1 - prep_length1;
    pool_room1_after_reg     <= headroom_size1 - prep_length1 - prep_length0;
  end

  // ===========================================================================
  // Counters
  // ===========================================================================
  reg  [NUM_GROUPS*COUNT_W-1:0] group_shared_reg;
  reg  [NUM_GROUPS*COUNT_W-1:0] group_headroom_reg;
  reg  [           COUNT_W-1:0] headroom_used_reg;
  reg  [NUM_GROUPS*COUNT_W-1:0] group_shared_next;
  reg  [NUM_GROUPS*COUNT_W-1:0] group_headroom_next;
  reg  [           COUNT_W-1:0] headroom_used_next;

  // ---------------------------------------------------------------------------
  // Groups decoded a stage ahead
  // ---------------------------------------------------------------------------
  wire [           GROUP_W-1:0] prep_group0 = ll_prep_group[0+:GROUP_W];
  wire [           GROUP_W-1:0] prep_group1 = ll_prep_group[GROUP_W+:GROUP_W];

  reg  [        NUM_GROUPS-1:0] group_select0_reg;
  reg  [        NUM_GROUPS-1:0] group_select1_reg;
  reg                           same_group_reg;

  always @(posedge clk) begin
    group_select0_reg <= {{(NUM_GROUPS - 1) {1'b0}}, 1'b1} << prep_group0;
    group_select1_reg <= {{(NUM_GROUPS - 1) {1'b0}}, 1'b1} << prep_group1;
    same_group_reg    <= (prep_group0 == prep_group1);
  end

  wire same_group = same_group_reg;

  function [COUNT_W-1:0] pick_group;
    input [NUM_GROUPS-1:0] select;
    input [NUM_GROUPS*COUNT_W-1:0] words;
    integer i;
    begin
      pick_group = {COUNT_W{1'b0}};
      for (i = 0; i < NUM_GROUPS; i = i + 1) begin
        pick_group = pick_group | (words[i*COUNT_W+:COUNT_W] & {COUNT_W{select[i]}});
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Counter reads for the decide stage
  // ---------------------------------------------------------------------------
  wire [COUNT_W-1:0] shared_read0 = pick_group(group_select0_reg, group_shared_reg);
  wire [COUNT_W-1:0] shared_read1 = pick_group(group_select1_reg, group_shared_reg);
  wire [COUNT_W-1:0] headroom_read0 = pick_group(group_select0_reg, group_headroom_reg);
  wire [COUNT_W-1:0] headroom_read1 = pick_group(group_select1_reg, group_headroom_reg);
  wire signed [SUM_W-1:0] shared0 = {2'b00, shared_read0};
  wire signed [SUM_W-1:0] shared1 = {2'b00, shared_read1};
  wire signed [SUM_W-1:0] headroom0 = {2'b00, headroom_read0};
  wire signed [SUM_W-1:0] headroom1 = {2'b00, headroom_read1};
  wire signed [SUM_W-1:0] pool_used = {2'b00, headroom_used_reg};

  // ---------------------------------------------------------------------------
  // Charge tests, lane 1 for each charge of lane 0
  // ---------------------------------------------------------------------------
  wire shared_fit1 = (shared1 <= shared_room1_reg);
  wire shared_fit1_after = same_group ? (shared1 <= shared_room1_after_reg) : shared_fit1;
  wire headroom_group_fit1 = (headroom1 <= headroom_room1_reg);
  wire headroom_group_fit1_after =
      same_group ? (headroom1 <= headroom_room1_after_reg) : headroom_group_fit1;
  wire headroom_fit1 = headroom_group_fit1 && (pool_used <= pool_room1_reg);
  wire headroom_fit1_after = headroom_group_fit1_after && (pool_used <= pool_room1_after_reg);

  assign ll_shared_ok0   = (shared0 <= shared_room0_reg);
  assign ll_headroom_ok0 = (headroom0 <= headroom_room0_reg) && (pool_used <= pool_room0_reg);
  assign ll_shared_ok1   = {shared_fit1, shared_fit1_after, shared_fit1};
  assign ll_headroom_ok1 = {headroom_fit1_after, headroom_fit1, headroom_fit1};

  // ---------------------------------------------------------------------------
  // Commits and releases
  // ---------------------------------------------------------------------------
  wire [L-1:0] commit = ll_req_valid & ll_commit_valid;
  wire [L-1:0] add_shared = commit & ~ll_commit_charge;
  wire [L-1:0] add_headroom = commit & ll_commit_charge;
  wire [L-1:0] rel_out = rel_valid & rel_last;
  wire [L-1:0] rel_shared = rel_out & ~rel_charge;
  wire [L-1:0] rel_headroom = rel_out & rel_charge;

  // ---------------------------------------------------------------------------
  // Group counters, released first and then charged
  // ---------------------------------------------------------------------------
  wire [NUM_GROUPS*COUNT_W-1:0] shared_base;
  wire [NUM_GROUPS*COUNT_W-1:0] headroom_base;

  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : g_base
      wire [1:0] shared_out = {1'b0, rel_shared[0] && (rel_group[0+:GROUP_W] == group)} +
          {1'b0, rel_shared[1] && (rel_group[GROUP_W+:GROUP_W] == group)};
      wire [1:0] headroom_out = {1'b0, rel_headroom[0] && (rel_group[0+:GROUP_W] == group)} +
          {1'b0, rel_headroom[1] && (rel_group[GROUP_W+:GROUP_W] == group)};
      assign shared_base[group*COUNT_W+:COUNT_W] =
          group_shared_reg[group*COUNT_W+:COUNT_W] - {{(COUNT_W - 2) {1'b0}}, shared_out};
      assign headroom_base[group*COUNT_W+:COUNT_W] =
          group_headroom_reg[group*COUNT_W+:COUNT_W] - {{(COUNT_W - 2) {1'b0}}, headroom_out};
    end
  endgenerate

  wire [COUNT_W-1:0] len0 = {{(COUNT_W - LEN_W) {1'b0}}, ll_req_length[0+:LEN_W]};
  wire [COUNT_W-1:0] len1 = {{(COUNT_W - LEN_W) {1'b0}}, ll_req_length[LEN_W+:LEN_W]};
  wire [COUNT_W-1:0] shared_base0 = pick_group(group_select0_reg, shared_base);
  wire [COUNT_W-1:0] shared_base1 = pick_group(group_select1_reg, shared_base);
  wire [COUNT_W-1:0] headroom_base0 = pick_group(group_select0_reg, headroom_base);
  wire [COUNT_W-1:0] headroom_base1 = pick_group(group_select1_reg, headroom_base);
  wire [COUNT_W-1:0] shared_add0 = shared_base0 + len0;
  wire [COUNT_W-1:0] shared_add1 = shared_base1 + len1;
  wire [COUNT_W-1:0] shared_add01 = shared_base0 + len0 + len1;
  wire [COUNT_W-1:0] headroom_add0 = headroom_base0 + len0;
  wire [COUNT_W-1:0] headroom_add1 = headroom_base1 + len1;
  wire [COUNT_W-1:0] headroom_add01 = headroom_base0 + len0 + len1;

  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : g_next
      wire hit0 = group_select0_reg[group];
      wire hit1 = group_select1_reg[group];

      always @* begin
        if (add_shared[0] && add_shared[1] && hit0 && hit1) begin
          group_shared_next[group*COUNT_W+:COUNT_W] = shared_add01;
        end else if (add_shared[0] && hit0) begin
          group_shared_next[group*COUNT_W+:COUNT_W] = shared_add0;
        end else if (add_shared[1] && hit1) begin
          group_shared_next[group*COUNT_W+:COUNT_W] = shared_add1;
        end else begin
          group_shared_next[group*COUNT_W+:COUNT_W] = shared_base[group*COUNT_W+:COUNT_W];
        end

        if (add_headroom[0] && add_headroom[1] && hit0 && hit1) begin
          group_headroom_next[group*COUNT_W+:COUNT_W] = headroom_add01;
        end else if (add_headroom[0] && hit0) begin
          group_headroom_next[group*COUNT_W+:COUNT_W] = headroom_add0;
        end else if (add_headroom[1] && hit1) begin
          group_headroom_next[group*COUNT_W+:COUNT_W] = headroom_add1;
        end else begin
          group_headroom_next[group*COUNT_W+:COUNT_W] = headroom_base[group*COUNT_W+:COUNT_W];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Headroom pool
  // ---------------------------------------------------------------------------
  wire [COUNT_W-1:0] pool_base = headroom_used_reg -
      {{(COUNT_W - 1) {1'b0}}, rel_headroom[0]} - {{(COUNT_W - 1) {1'b0}}, rel_headroom[1]};
  wire [COUNT_W-1:0] pool_add0 = pool_base + len0;
  wire [COUNT_W-1:0] pool_add1 = pool_base + len1;
  wire [COUNT_W-1:0] pool_add01 = pool_base + len0 + len1;

  always @* begin
    case (add_headroom)
      2'b01:   headroom_used_next = pool_add0;
      2'b10:   headroom_used_next = pool_add1;
      2'b11:   headroom_used_next = pool_add01;
      default: headroom_used_next = pool_base;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      group_shared_reg   <= {(NUM_GROUPS * COUNT_W) {1'b0}};
      group_headroom_reg <= {(NUM_GROUPS * COUNT_W) {1'b0}};
      headroom_used_reg  <= {COUNT_W{1'b0}};
    end else begin
      group_shared_reg   <= group_shared_next;
      group_headroom_reg <= group_headroom_next;
      headroom_used_reg  <= headroom_used_next;
    end
  end

  // ===========================================================================
  // Pause state
  // ===========================================================================
  wire signed [COUNT_W+1:0] shared_free = {pool_shared_free[COUNT_W], pool_shared_free};
  wire signed [COUNT_W+1:0] shared_xoff_margin = $signed({2'b00, cfg_shared_xoff_margin});
  wire signed [COUNT_W+1:0] shared_xon_margin = $signed({2'b00, cfg_shared_xon_margin});

  wire pool_xoff = (shared_free < shared_xoff_margin) || (pool_desc_free < cfg_desc_xoff_margin);
  wire pool_xon = (shared_free >= shared_xon_margin) && (pool_desc_free >= cfg_desc_xon_margin);

  reg [NUM_GROUPS-1:0] xoff_reg;
  reg [NUM_GROUPS-1:0] xoff_next;
  reg [NUM_GROUPS-1:0] pause_reg;
  reg [NUM_GROUPS-1:0] pause_next;

  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : g_pause
      localparam PRIO = group % NUM_CLASSES;
      wire [COUNT_W:0] total = {1'b0, group_shared_reg[group*COUNT_W+:COUNT_W]} +
          {1'b0, group_headroom_reg[group*COUNT_W+:COUNT_W]};
      wire group_xoff = (total >= {1'b0, cfg_xoff[PRIO*COUNT_W+:COUNT_W]});
      wire group_xon = (total < {1'b0, cfg_xon[PRIO*COUNT_W+:COUNT_W]});

      always @* begin
        if (group_xoff || pool_xoff) begin
          xoff_next[group] = 1'b1;
        end else if (group_xon && pool_xon) begin
          xoff_next[group] = 1'b0;
        end else begin
          xoff_next[group] = xoff_reg[group];
        end
        pause_next[group] = cfg_lossless[PRIO] & xoff_next[group];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      xoff_reg  <= {NUM_GROUPS{1'b0}};
      pause_reg <= {NUM_GROUPS{1'b0}};
    end else begin
      xoff_reg  <= xoff_next;
      pause_reg <= pause_next;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  // Gated by the reset itself so the first cycle of a reset is quiet as well
  assign m_pause            = pause_reg & {NUM_GROUPS{rst_n}};
  assign obs_group_shared   = group_shared_reg;
  assign obs_group_headroom = group_headroom_reg;
  assign obs_headroom_used  = headroom_used_reg;

endmodule
