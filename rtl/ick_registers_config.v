// =============================================================================
// ick_registers_config.v : shadow, active and direct configuration
// =============================================================================
`include "ick_defs.vh"

module ick_registers_config #(
    `include "ick_params.vh"
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            access_valid,
    input  wire                            access_write,
    input  wire [     `ICK_APB_ADDR_W-1:0] access_addr,
    input  wire [                    31:0] access_wdata,
    input  wire [                    31:0] access_wmask,
    output wire                            resp_valid,
    output wire                            resp_hit,
    output wire [                    31:0] resp_data,
    output wire                            commit_busy,
    output wire                            commit_refused,
    output wire [ NUM_QUEUES*POLICY_W-1:0] cfg_policy,
    output wire [  NUM_QUEUES*ALPHA_W-1:0] cfg_alpha,
    output wire [  NUM_QUEUES*COUNT_W-1:0] cfg_min,
    output wire [  NUM_QUEUES*COUNT_W-1:0] cfg_max,
    output wire [             COUNT_W-1:0] cfg_shared_size,
    output wire [            DCOUNT_W-1:0] cfg_desc_reserve,
    output wire [           NUM_PRIOS-1:0] cfg_lossless,
    output wire [   NUM_PRIOS*COUNT_W-1:0] cfg_group_limit,
    output wire [   NUM_PRIOS*COUNT_W-1:0] cfg_headroom_limit,
    output wire [   NUM_PRIOS*COUNT_W-1:0] cfg_xoff,
    output wire [   NUM_PRIOS*COUNT_W-1:0] cfg_xon,
    output wire [             COUNT_W-1:0] cfg_headroom_size,
    output wire [             COUNT_W-1:0] cfg_shared_xoff_margin,
    output wire [             COUNT_W-1:0] cfg_shared_xon_margin,
    output wire [            DCOUNT_W-1:0] cfg_desc_xoff_margin,
    output wire [            DCOUNT_W-1:0] cfg_desc_xon_margin,
    output wire [  NUM_QUEUES*LEVEL_W-1:0] cfg_level,
    output wire [NUM_QUEUES*QUANTUM_W-1:0] cfg_quantum,
    output wire [  NUM_PORTS*CREDIT_W-1:0] cfg_credit_limit
);

  localparam INDEX_W = 8;
  localparam FIELD_W = 3;
  localparam SUM_W = COUNT_W + QUEUE_W + 2;

  localparam [COUNT_W-1:0] CELLS_RESET = NUM_CELLS[COUNT_W-1:0];
  localparam [SUM_W-1:0] SUM_LIMIT = NUM_CELLS[SUM_W-1:0];
  localparam [ALPHA_W-1:0] ALPHA_RESET = `ICK_ALPHA_ONE;
  localparam [QUANTUM_W-1:0] QUANTUM_RESET = 8'd64;
  localparam [CREDIT_W-1:0] CREDIT_RESET = 8'd32;

  // Global shadow words, by address bits [4:2]
  localparam [FIELD_W-1:0] FIELD_SHARED_SIZE = 3'd0;
  localparam [FIELD_W-1:0] FIELD_HEADROOM_SIZE = 3'd1;
  localparam [FIELD_W-1:0] FIELD_DESC_RESERVE = 3'd2;
  localparam [FIELD_W-1:0] FIELD_LOSSLESS = 3'd3;
  localparam [FIELD_W-1:0] FIELD_SHARED_XOFF = 3'd4;
  localparam [FIELD_W-1:0] FIELD_SHARED_XON = 3'd5;
  localparam [FIELD_W-1:0] FIELD_DESC_XOFF = 3'd6;
  localparam [FIELD_W-1:0] FIELD_DESC_XON = 3'd7;

  // Per-priority and per-queue words, by address bits [3:2]
  localparam [FIELD_W-1:0] FIELD_GROUP_LIMIT = 3'd0;
  localparam [FIELD_W-1:0] FIELD_HEADROOM_LIMIT = 3'd1;
  localparam [FIELD_W-1:0] FIELD_XOFF = 3'd2;
  localparam [FIELD_W-1:0] FIELD_XON = 3'd3;
  localparam [FIELD_W-1:0] FIELD_POLICY = 3'd0;
  localparam [FIELD_W-1:0] FIELD_MIN = 3'd1;
  localparam [FIELD_W-1:0] FIELD_MAX = 3'd2;
  localparam [FIELD_W-1:0] FIELD_SCHED = 3'd3;

  localparam ALPHA_LSB = 4;
  localparam QUANTUM_LSB = 8;

  localparam COMMIT_W = 2;
  localparam [COMMIT_W-1:0] COMMIT_IDLE = 2'd0;
  localparam [COMMIT_W-1:0] COMMIT_SWEEP = 2'd1;
  localparam [COMMIT_W-1:0] COMMIT_CHECK = 2'd2;
  localparam [COMMIT_W-1:0] COMMIT_APPLY = 2'd3;

  // ---------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------
  // Word-aligned by the caller, and no field sits above bit 15
  // verilator lint_off UNUSEDSIGNAL
  wire [`ICK_APB_ADDR_W-1:0] addr = access_addr;
  wire [15:0] unused_wdata = access_wdata[31:16] | access_wmask[31:16];
  // verilator lint_on UNUSEDSIGNAL
  wire is_control = (addr[15:2] == 14'h0002);
  wire is_global = (addr[15:5] == 11'h008);
  wire is_prio = (addr[15:8] == 8'h02) && (addr[7:4] < NUM_PRIOS);
  wire is_credit = (addr[15:8] == 8'h03) && (addr[7:2] < NUM_PORTS);
  wire is_queue = (addr[15:12] == 4'h1) && (addr[11:4] < NUM_QUEUES);

  reg decode_valid_reg;
  reg decode_write_reg;
  reg decode_control_reg;
  reg decode_global_reg;
  reg decode_prio_reg;
  reg decode_credit_reg;
  reg decode_queue_reg;
  reg [INDEX_W-1:0] decode_index_reg;
  reg [FIELD_W-1:0] decode_field_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      decode_valid_reg   <= 1'b0;
      decode_write_reg   <= 1'b0;
      decode_control_reg <= 1'b0;
      decode_global_reg  <= 1'b0;
      decode_prio_reg    <= 1'b0;
      decode_credit_reg  <= 1'b0;
      decode_queue_reg   <= 1'b0;
      decode_index_reg   <= {INDEX_W{1'b0}};
      decode_field_reg   <= {FIELD_W{1'b0}};
    end else begin
      decode_valid_reg <= access_valid;
      if (access_valid) begin
        decode_write_reg <= access_write;
        decode_control_reg <= is_control;
        decode_global_reg <= is_global;
        decode_prio_reg <= is_prio;
        decode_credit_reg <= is_credit;
        decode_queue_reg <= is_queue;
        decode_index_reg   <= is_credit ? {2'b00, addr[7:2]} :
                              is_prio ? {4'h0, addr[7:4]} : addr[11:4];
        decode_field_reg <= is_global ? addr[4:2] : {1'b0, addr[3:2]};
      end
    end
  end

  wire write_go = decode_valid_reg && decode_write_reg;
  wire write_global = write_go && decode_global_reg;
  wire commit_start = write_go && decode_control_reg && access_wmask[0] && access_wdata[0];

  // ---------------------------------------------------------------------------
  // Write data by field
  // ---------------------------------------------------------------------------
  wire [POLICY_W-1:0] policy_data = access_wdata[0+:POLICY_W];
  wire [POLICY_W-1:0] policy_mask = access_wmask[0+:POLICY_W];
  wire [ALPHA_W-1:0] alpha_data = access_wdata[ALPHA_LSB+:ALPHA_W];
  wire [ALPHA_W-1:0] alpha_mask = access_wmask[ALPHA_LSB+:ALPHA_W];
  wire [COUNT_W-1:0] count_data = access_wdata[0+:COUNT_W];
  wire [COUNT_W-1:0] count_mask = access_wmask[0+:COUNT_W];
  wire [DCOUNT_W-1:0] dcount_data = access_wdata[0+:DCOUNT_W];
  wire [DCOUNT_W-1:0] dcount_mask = access_wmask[0+:DCOUNT_W];
  wire [NUM_PRIOS-1:0] lossless_data = access_wdata[0+:NUM_PRIOS];
  wire [NUM_PRIOS-1:0] lossless_mask = access_wmask[0+:NUM_PRIOS];
  wire [LEVEL_W-1:0] level_data = access_wdata[0+:LEVEL_W];
  wire [LEVEL_W-1:0] level_mask = access_wmask[0+:LEVEL_W];
  wire [QUANTUM_W-1:0] quantum_data = access_wdata[QUANTUM_LSB+:QUANTUM_W];
  wire [QUANTUM_W-1:0] quantum_mask = access_wmask[QUANTUM_LSB+:QUANTUM_W];
  wire [CREDIT_W-1:0] credit_data = access_wdata[0+:CREDIT_W];
  wire [CREDIT_W-1:0] credit_mask = access_wmask[0+:CREDIT_W];

  reg [COMMIT_W-1:0] commit_state_reg;
  wire apply = (commit_state_reg == COMMIT_APPLY);

  // ---------------------------------------------------------------------------
  // Global shadow and active settings
  // ---------------------------------------------------------------------------
  reg [COUNT_W-1:0] shadow_shared_size_reg;
  reg [COUNT_W-1:0] shadow_headroom_size_reg;
  reg [DCOUNT_W-1:0] shadow_desc_reserve_reg;
  reg [NUM_PRIOS-1:0] shadow_lossless_reg;
  reg [COUNT_W-1:0] shadow_shared_xoff_reg;
  reg [COUNT_W-1:0] shadow_shared_xon_reg;
  reg [DCOUNT_W-1:0] shadow_desc_xoff_reg;
  reg [DCOUNT_W-1:0] shadow_desc_xon_reg;
  reg [COUNT_W-1:0] active_shared_size_reg;
  reg [COUNT_W-1:0] active_headroom_size_reg;
  reg [DCOUNT_W-1:0] active_desc_reserve_reg;
  reg [NUM_PRIOS-1:0] active_lossless_reg;
  reg [COUNT_W-1:0] active_shared_xoff_reg;
  reg [COUNT_W-1:0] active_shared_xon_reg;
  reg [DCOUNT_W-1:0] active_desc_xoff_reg;
  reg [DCOUNT_W-1:0] active_desc_xon_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_shared_size_reg   <= CELLS_RESET;
      shadow_headroom_size_reg <= {COUNT_W{1'b0}};
      shadow_desc_reserve_reg  <= {DCOUNT_W{1'b0}};
      shadow_lossless_reg      <= {NUM_PRIOS{1'b0}};
      shadow_shared_xoff_reg   <= {COUNT_W{1'b0}};
      shadow_shared_xon_reg    <= {COUNT_W{1'b0}};
      shadow_desc_xoff_reg     <= {DCOUNT_W{1'b0}};
      shadow_desc_xon_reg      <= {DCOUNT_W{1'b0}};
    end else if (write_global) begin
      case (decode_field_reg)
        FIELD_SHARED_SIZE:
        shadow_shared_size_reg <= (shadow_shared_size_reg & ~count_mask) | (count_data & count_mask);
        FIELD_HEADROOM_SIZE:
        shadow_headroom_size_reg <= (shadow_headroom_size_reg & ~count_mask) |
            (count_data & count_mask);
        FIELD_DESC_RESERVE:
        shadow_desc_reserve_reg <= (shadow_desc_reserve_reg & ~dcount_mask) |
            (dcount_data & dcount_mask);
        FIELD_LOSSLESS:
        shadow_lossless_reg <= (shadow_lossless_reg & ~lossless_mask) |
            (lossless_data & lossless_mask);
        FIELD_SHARED_XOFF:
        shadow_shared_xoff_reg <= (shadow_shared_xoff_reg & ~count_mask) | (count_data & count_mask);
        FIELD_SHARED_XON:
        shadow_shared_xon_reg <= (shadow_shared_xon_reg & ~count_mask) | (count_data & count_mask);
        FIELD_DESC_XOFF:
        shadow_desc_xoff_reg <= (shadow_desc_xoff_reg & ~dcount_mask) | (dcount_data & dcount_mask);
        FIELD_DESC_XON:
        shadow_desc_xon_reg <= (shadow_desc_xon_reg & ~dcount_mask) | (dcount_data & dcount_mask);
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_shared_size_reg   <= CELLS_RESET;
      active_headroom_size_reg <= {COUNT_W{1'b0}};
      active_desc_reserve_reg  <= {DCOUNT_W{1'b0}};
      active_lossless_reg      <= {NUM_PRIOS{1'b0}};
      active_shared_xoff_reg   <= {COUNT_W{1'b0}};
      active_shared_xon_reg    <= {COUNT_W{1'b0}};
      active_desc_xoff_reg     <= {DCOUNT_W{1'b0}};
      active_desc_xon_reg      <= {DCOUNT_W{1'b0}};
    end else if (apply) begin
      active_shared_size_reg   <= shadow_shared_size_reg;
      active_headroom_size_reg <= shadow_headroom_size_reg;
      active_desc_reserve_reg  <= shadow_desc_reserve_reg;
      active_lossless_reg      <= shadow_lossless_reg;
      active_shared_xoff_reg   <= shadow_shared_xoff_reg;
      active_shared_xon_reg    <= shadow_shared_xon_reg;
      active_desc_xoff_reg     <= shadow_desc_xoff_reg;
      active_desc_xon_reg      <= shadow_desc_xon_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-priority shadow and active settings
  // ---------------------------------------------------------------------------
  wire [NUM_PRIOS*COUNT_W-1:0] shadow_group_limit;
  wire [NUM_PRIOS*COUNT_W-1:0] shadow_headroom_limit;
  wire [NUM_PRIOS*COUNT_W-1:0] shadow_xoff;
  wire [NUM_PRIOS*COUNT_W-1:0] shadow_xon;

  genvar prio;
  generate
    for (prio = 0; prio < NUM_PRIOS; prio = prio + 1) begin : g_prio
      wire write_prio = write_go && decode_prio_reg && (decode_index_reg == prio);
      reg [COUNT_W-1:0] shadow_group_limit_reg;
      reg [COUNT_W-1:0] shadow_headroom_limit_reg;
      reg [COUNT_W-1:0] shadow_xoff_reg;
      reg [COUNT_W-1:0] shadow_xon_reg;
      reg [COUNT_W-1:0] active_group_limit_reg;
      reg [COUNT_W-1:0] active_headroom_limit_reg;
      reg [COUNT_W-1:0] active_xoff_reg;
      reg [COUNT_W-1:0] active_xon_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          shadow_group_limit_reg    <= CELLS_RESET;
          shadow_headroom_limit_reg <= {COUNT_W{1'b0}};
          shadow_xoff_reg           <= CELLS_RESET;
          shadow_xon_reg            <= CELLS_RESET;
        end else if (write_prio) begin
          case (decode_field_reg)
            FIELD_GROUP_LIMIT:
            shadow_group_limit_reg <= (shadow_group_limit_reg & ~count_mask) |
                (count_data & count_mask);
            FIELD_HEADROOM_LIMIT:
            shadow_headroom_limit_reg <= (shadow_headroom_limit_reg & ~count_mask) |
                (count_data & count_mask);
            FIELD_XOFF:
            shadow_xoff_reg <= (shadow_xoff_reg & ~count_mask) | (count_data & count_mask);
            FIELD_XON: shadow_xon_reg <= (shadow_xon_reg & ~count_mask) | (count_data & count_mask);
            default: ;
          endcase
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          active_group_limit_reg    <= CELLS_RESET;
          active_headroom_limit_reg <= {COUNT_W{1'b0}};
          active_xoff_reg           <= CELLS_RESET;
          active_xon_reg            <= CELLS_RESET;
        end else if (apply) begin
          active_group_limit_reg    <= shadow_group_limit_reg;
          active_headroom_limit_reg <= shadow_headroom_limit_reg;
          active_xoff_reg           <= shadow_xoff_reg;
          active_xon_reg            <= shadow_xon_reg;
        end
      end

      assign shadow_group_limit[prio*COUNT_W+:COUNT_W]    = shadow_group_limit_reg;
      assign shadow_headroom_limit[prio*COUNT_W+:COUNT_W] = shadow_headroom_limit_reg;
      assign shadow_xoff[prio*COUNT_W+:COUNT_W]           = shadow_xoff_reg;
      assign shadow_xon[prio*COUNT_W+:COUNT_W]            = shadow_xon_reg;
      assign cfg_group_limit[prio*COUNT_W+:COUNT_W]       = active_group_limit_reg;
      assign cfg_headroom_limit[prio*COUNT_W+:COUNT_W]    = active_headroom_limit_reg;
      assign cfg_xoff[prio*COUNT_W+:COUNT_W]              = active_xoff_reg;
      assign cfg_xon[prio*COUNT_W+:COUNT_W]               = active_xon_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Per-port credit limits, direct
  // ---------------------------------------------------------------------------
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire write_credit = write_go && decode_credit_reg && (decode_index_reg == port);
      reg [CREDIT_W-1:0] credit_limit_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          credit_limit_reg <= CREDIT_RESET;
        end else if (write_credit) begin
          credit_limit_reg <= (credit_limit_reg & ~credit_mask) | (credit_data & credit_mask);
        end
      end

      assign cfg_credit_limit[port*CREDIT_W+:CREDIT_W] = credit_limit_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Per-queue settings, shadowed except the scheduler fields
  // ---------------------------------------------------------------------------
  wire [NUM_QUEUES*POLICY_W-1:0] shadow_policy;
  wire [ NUM_QUEUES*ALPHA_W-1:0] shadow_alpha;
  wire [ NUM_QUEUES*COUNT_W-1:0] shadow_min;
  wire [ NUM_QUEUES*COUNT_W-1:0] shadow_max;

  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      wire write_queue = write_go && decode_queue_reg && (decode_index_reg == queue);
      reg [POLICY_W-1:0] shadow_policy_reg;
      reg [ALPHA_W-1:0] shadow_alpha_reg;
      reg [COUNT_W-1:0] shadow_min_reg;
      reg [COUNT_W-1:0] shadow_max_reg;
      reg [POLICY_W-1:0] active_policy_reg;
      reg [ALPHA_W-1:0] active_alpha_reg;
      reg [COUNT_W-1:0] active_min_reg;
      reg [COUNT_W-1:0] active_max_reg;
      reg [LEVEL_W-1:0] level_reg;
      reg [QUANTUM_W-1:0] quantum_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          shadow_policy_reg <= `ICK_POLICY_SHARING;
          shadow_alpha_reg  <= ALPHA_RESET;
          shadow_min_reg    <= {COUNT_W{1'b0}};
          shadow_max_reg    <= CELLS_RESET;
          level_reg         <= {LEVEL_W{1'b0}};
          quantum_reg       <= QUANTUM_RESET;
        end else if (write_queue) begin
          case (decode_field_reg)
            FIELD_POLICY: begin
              shadow_policy_reg <= (shadow_policy_reg & ~policy_mask) | (policy_data & policy_mask);
              shadow_alpha_reg <= (shadow_alpha_reg & ~alpha_mask) | (alpha_data & alpha_mask);
            end
            FIELD_MIN: shadow_min_reg <= (shadow_min_reg & ~count_mask) | (count_data & count_mask);
            FIELD_MAX: shadow_max_reg <= (shadow_max_reg & ~count_mask) | (count_data & count_mask);
            FIELD_SCHED: begin
              level_reg   <= (level_reg & ~level_mask) | (level_data & level_mask);
              quantum_reg <= (quantum_reg & ~quantum_mask) | (quantum_data & quantum_mask);
            end
            default: ;
          endcase
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          active_policy_reg <= `ICK_POLICY_SHARING;
          active_alpha_reg  <= ALPHA_RESET;
          active_min_reg    <= {COUNT_W{1'b0}};
          active_max_reg    <= CELLS_RESET;
        end else if (apply) begin
          active_policy_reg <= shadow_policy_reg;
          active_alpha_reg  <= shadow_alpha_reg;
          active_min_reg    <= shadow_min_reg;
          active_max_reg    <= shadow_max_reg;
        end
      end

      assign shadow_policy[queue*POLICY_W+:POLICY_W] = shadow_policy_reg;
      assign shadow_alpha[queue*ALPHA_W+:ALPHA_W]    = shadow_alpha_reg;
      assign shadow_min[queue*COUNT_W+:COUNT_W]      = shadow_min_reg;
      assign shadow_max[queue*COUNT_W+:COUNT_W]      = shadow_max_reg;
      assign cfg_policy[queue*POLICY_W+:POLICY_W]    = active_policy_reg;
      assign cfg_alpha[queue*ALPHA_W+:ALPHA_W]       = active_alpha_reg;
      assign cfg_min[queue*COUNT_W+:COUNT_W]         = active_min_reg;
      assign cfg_max[queue*COUNT_W+:COUNT_W]         = active_max_reg;
      assign cfg_level[queue*LEVEL_W+:LEVEL_W]       = level_reg;
      assign cfg_quantum[queue*QUANTUM_W+:QUANTUM_W] = quantum_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Commit check sweep
  // ---------------------------------------------------------------------------
  reg  [   QUEUE_W:0] sweep_count_reg;
  reg  [ COUNT_W-1:0] sweep_term_reg;
  reg                 sweep_term_valid_reg;
  reg  [   SUM_W-1:0] sweep_sum_reg;
  reg                 commit_refused_reg;
  reg                 commit_done_reg;

  wire [ QUEUE_W-1:0] sweep_queue = sweep_count_reg[QUEUE_W-1:0];
  wire [POLICY_W-1:0] sweep_policy = shadow_policy[sweep_queue*POLICY_W+:POLICY_W];
  wire [ COUNT_W-1:0] sweep_min = shadow_min[sweep_queue*COUNT_W+:COUNT_W];
  wire [ COUNT_W-1:0] sweep_max = shadow_max[sweep_queue*COUNT_W+:COUNT_W];
  wire                sweep_more = (sweep_count_reg < NUM_QUEUES);

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_state_reg     <= COMMIT_IDLE;
      sweep_count_reg      <= {(QUEUE_W + 1) {1'b0}};
      sweep_term_valid_reg <= 1'b0;
      commit_refused_reg   <= 1'b0;
      commit_done_reg      <= 1'b0;
    end else begin
      commit_refused_reg <= 1'b0;
      commit_done_reg    <= 1'b0;
      case (commit_state_reg)
        COMMIT_IDLE: begin
          sweep_count_reg <= {(QUEUE_W + 1) {1'b0}};
          if (commit_start) commit_state_reg <= COMMIT_SWEEP;
        end
        COMMIT_SWEEP: begin
          sweep_term_valid_reg <= sweep_more;
          if (sweep_more) sweep_count_reg <= sweep_count_reg + 1'b1;
          else if (!sweep_term_valid_reg) commit_state_reg <= COMMIT_CHECK;
        end
        COMMIT_CHECK: begin
          if (sweep_sum_reg <= SUM_LIMIT) begin
            commit_state_reg <= COMMIT_APPLY;
          end else begin
            commit_state_reg   <= COMMIT_IDLE;
            commit_refused_reg <= 1'b1;
            commit_done_reg    <= 1'b1;
          end
        end
        default: begin
          commit_state_reg <= COMMIT_IDLE;
          commit_done_reg  <= 1'b1;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (sweep_policy == `ICK_POLICY_PARTITION) sweep_term_reg <= sweep_max;
    else if (sweep_policy == `ICK_POLICY_MIN_ALLOC || sweep_policy == `ICK_POLICY_DYNAMIC)
      sweep_term_reg <= sweep_min;
    else sweep_term_reg <= {COUNT_W{1'b0}};

    if (commit_state_reg == COMMIT_IDLE) begin
      sweep_sum_reg <= {{(SUM_W - COUNT_W) {1'b0}}, shadow_shared_size_reg} +
          {{(SUM_W - COUNT_W) {1'b0}}, shadow_headroom_size_reg};
    end else if (sweep_term_valid_reg) begin
      sweep_sum_reg <= sweep_sum_reg + {{(SUM_W - COUNT_W) {1'b0}}, sweep_term_reg};
    end
  end

  // ---------------------------------------------------------------------------
  // Read select
  // ---------------------------------------------------------------------------
  wire [QUEUE_W-1:0] read_queue = decode_index_reg[QUEUE_W-1:0];
  wire [PRIO_W-1:0] read_prio = decode_index_reg[PRIO_W-1:0];
  wire [PORT_W-1:0] read_port = decode_index_reg[PORT_W-1:0];

  reg select_valid_reg;
  reg select_hit_reg;
  reg [31:0] select_queue_reg;
  reg [31:0] select_prio_reg;
  reg [31:0] select_other_reg;
  reg [31:0] global_word;
  reg [31:0] queue_word;
  reg [31:0] prio_word;

  always @(*) begin
    case (decode_field_reg)
      FIELD_SHARED_SIZE:   global_word = {{(32 - COUNT_W) {1'b0}}, shadow_shared_size_reg};
      FIELD_HEADROOM_SIZE: global_word = {{(32 - COUNT_W) {1'b0}}, shadow_headroom_size_reg};
      FIELD_DESC_RESERVE:  global_word = {{(32 - DCOUNT_W) {1'b0}}, shadow_desc_reserve_reg};
      FIELD_LOSSLESS:      global_word = {{(32 - NUM_PRIOS) {1'b0}}, shadow_lossless_reg};
      FIELD_SHARED_XOFF:   global_word = {{(32 - COUNT_W) {1'b0}}, shadow_shared_xoff_reg};
      FIELD_SHARED_XON:    global_word = {{(32 - COUNT_W) {1'b0}}, shadow_shared_xon_reg};
      FIELD_DESC_XOFF:     global_word = {{(32 - DCOUNT_W) {1'b0}}, shadow_desc_xoff_reg};
      default:             global_word = {{(32 - DCOUNT_W) {1'b0}}, shadow_desc_xon_reg};
    endcase
  end

  always @(*) begin
    queue_word = 32'd0;
    case (decode_field_reg)
      FIELD_POLICY: begin
        queue_word[0+:POLICY_W]        = shadow_policy[read_queue*POLICY_W+:POLICY_W];
        queue_word[ALPHA_LSB+:ALPHA_W] = shadow_alpha[read_queue*ALPHA_W+:ALPHA_W];
      end
      FIELD_MIN: queue_word[0+:COUNT_W] = shadow_min[read_queue*COUNT_W+:COUNT_W];
      FIELD_MAX: queue_word[0+:COUNT_W] = shadow_max[read_queue*COUNT_W+:COUNT_W];
      default: begin
        queue_word[0+:LEVEL_W]             = cfg_level[read_queue*LEVEL_W+:LEVEL_W];
        queue_word[QUANTUM_LSB+:QUANTUM_W] = cfg_quantum[read_queue*QUANTUM_W+:QUANTUM_W];
      end
    endcase
  end

  always @(*) begin
    prio_word = 32'd0;
    case (decode_field_reg)
      FIELD_GROUP_LIMIT: prio_word[0+:COUNT_W] = shadow_group_limit[read_prio*COUNT_W+:COUNT_W];
      FIELD_HEADROOM_LIMIT:
      prio_word[0+:COUNT_W] = shadow_headroom_limit[read_prio*COUNT_W+:COUNT_W];
      FIELD_XOFF: prio_word[0+:COUNT_W] = shadow_xoff[read_prio*COUNT_W+:COUNT_W];
      default: prio_word[0+:COUNT_W] = shadow_xon[read_prio*COUNT_W+:COUNT_W];
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      select_valid_reg <= 1'b0;
      select_hit_reg   <= 1'b0;
    end else begin
      select_valid_reg <= decode_valid_reg && !commit_start;
      select_hit_reg    <= decode_control_reg || decode_global_reg || decode_prio_reg ||
                           decode_credit_reg || decode_queue_reg;
    end
  end

  always @(posedge clk) begin
    select_queue_reg <= decode_queue_reg ? queue_word : 32'd0;
    select_prio_reg  <= decode_prio_reg ? prio_word : 32'd0;
    if (decode_global_reg) select_other_reg <= global_word;
    else if (decode_credit_reg)
      select_other_reg <= {
        {(32 - CREDIT_W) {1'b0}}, cfg_credit_limit[read_port*CREDIT_W+:CREDIT_W]
      };
    else select_other_reg <= 32'd0;
  end

  // ---------------------------------------------------------------------------
  // Access response
  // ---------------------------------------------------------------------------
  reg resp_valid_reg;
  reg resp_hit_reg;
  reg [31:0] resp_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_reg <= 1'b0;
      resp_hit_reg   <= 1'b0;
      resp_data_reg  <= 32'd0;
    end else if (select_valid_reg) begin
      resp_valid_reg <= 1'b1;
      resp_hit_reg   <= select_hit_reg;
      resp_data_reg  <= select_queue_reg | select_prio_reg | select_other_reg;
    end else begin
      resp_valid_reg <= commit_done_reg;
      resp_hit_reg   <= commit_done_reg;
      resp_data_reg  <= 32'd0;
    end
  end

  assign resp_valid             = resp_valid_reg;
  assign resp_hit               = resp_hit_reg;
  assign resp_data              = resp_data_reg;
  assign commit_busy            = (commit_state_reg != COMMIT_IDLE);
  assign commit_refused         = commit_refused_reg;
  assign cfg_shared_size        = active_shared_size_reg;
  assign cfg_headroom_size      = active_headroom_size_reg;
  assign cfg_desc_reserve       = active_desc_reserve_reg;
  assign cfg_lossless           = active_lossless_reg;
  assign cfg_shared_xoff_margin = active_shared_xoff_reg;
  assign cfg_shared_xon_margin  = active_shared_xon_reg;
  assign cfg_desc_xoff_margin   = active_desc_xoff_reg;
  assign cfg_desc_xon_margin    = active_desc_xon_reg;

endmodule
