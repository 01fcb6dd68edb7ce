// =============================================================================
// ick_registers_monitor.v : status, sticky errors, counters and watermarks
// =============================================================================
`include "ick_defs.vh"

module ick_registers_monitor #(
    `include "ick_params.vh"
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          access_valid,
    input  wire                          access_write,
    input  wire [   `ICK_APB_ADDR_W-1:0] access_addr,
    input  wire [                  31:0] access_wdata,
    input  wire [                  31:0] access_wmask,
    output wire                          resp_valid,
    output wire                          resp_hit,
    output wire [                  31:0] resp_data,
    input  wire                          units_init_done,
    input  wire                          commit_busy,
    input  wire                          commit_refused,
    input  wire [        `ICK_LANES-1:0] drop_valid,
    input  wire [        `ICK_LANES-1:0] drop_invalid,
    input  wire [NUM_QUEUES*COUNT_W-1:0] obs_queue_count,
    input  wire [           COUNT_W-1:0] obs_shared_used,
    input  wire [           COUNT_W-1:0] obs_buffer_used,
    input  wire [          DCOUNT_W-1:0] obs_desc_used,
    input  wire [           COUNT_W-1:0] obs_headroom_used,
    input  wire [NUM_GROUPS*COUNT_W-1:0] obs_group_shared,
    input  wire [NUM_GROUPS*COUNT_W-1:0] obs_group_headroom,
    input  wire [           COUNT_W-1:0] obs_free_cells,
    input  wire [        NUM_GROUPS-1:0] pause_state,
    input  wire [         NUM_PORTS-1:0] err_credit_overflow
);

  localparam INDEX_W = 8;
  localparam WORD_W = 5;
  localparam TOTAL_W = COUNT_W + 1;
  localparam PAUSE_WORDS = (NUM_GROUPS + 31) / 32;
  localparam PAUSE_INDEX_W = (PAUSE_WORDS > 1) ? $clog2(PAUSE_WORDS) : 1;
  localparam PAUSE_W = (1 << PAUSE_INDEX_W) * 32;

  localparam [31:0] ID_VALUE = 32'h49434B01;

  // Global words, by address bits [6:2]
  localparam [WORD_W-1:0] WORD_ID = 5'd0;
  localparam [WORD_W-1:0] WORD_STATUS = 5'd1;
  localparam [WORD_W-1:0] WORD_ERROR = 5'd3;
  localparam [WORD_W-1:0] WORD_CREDIT_OVERFLOW = 5'd4;
  localparam [WORD_W-1:0] WORD_FREE_CELLS = 5'd8;
  localparam [WORD_W-1:0] WORD_BUFFER_USED = 5'd9;
  localparam [WORD_W-1:0] WORD_SHARED_USED = 5'd10;
  localparam [WORD_W-1:0] WORD_HEADROOM_USED = 5'd11;
  localparam [WORD_W-1:0] WORD_DESC_USED = 5'd12;
  localparam [WORD_W-1:0] WORD_INVALID_COUNT = 5'd13;
  localparam [WORD_W-1:0] WORD_BUFFER_MARK = 5'd16;
  localparam [WORD_W-1:0] WORD_SHARED_MARK = 5'd17;
  localparam [WORD_W-1:0] WORD_HEADROOM_MARK = 5'd18;
  localparam [WORD_W-1:0] WORD_DESC_MARK = 5'd19;

  localparam [5:0] BLOCK_QUEUE_COUNT = 6'b001000;
  localparam [5:0] BLOCK_QUEUE_MARK = 6'b001001;
  localparam [5:0] BLOCK_GROUP_MARK = 6'b001010;
  localparam [5:0] BLOCK_PAUSE = 6'b001011;

  // ---------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------
  // Word-aligned by the caller, so the byte bits are not decoded
  // verilator lint_off UNUSEDSIGNAL
  wire [1:0] access_byte = access_addr[1:0];
  // verilator lint_on UNUSEDSIGNAL
  wire [WORD_W-1:0] access_word = access_addr[6:2];
  wire [INDEX_W-1:0] access_index = access_addr[9:2];
  wire global_mapped = (access_word == WORD_ID) || (access_word == WORD_STATUS) ||
                       (access_word == WORD_ERROR) || (access_word == WORD_CREDIT_OVERFLOW) ||
                       ((access_word >= WORD_FREE_CELLS) && (access_word <= WORD_INVALID_COUNT)) ||
                       ((access_word >= WORD_BUFFER_MARK) && (access_word <= WORD_DESC_MARK));
  wire is_global = (access_addr[15:7] == 9'd0) && global_mapped;
  wire is_queue_count = (access_addr[15:10] == BLOCK_QUEUE_COUNT) && (access_index < NUM_QUEUES);
  wire is_queue_mark = (access_addr[15:10] == BLOCK_QUEUE_MARK) && (access_index < NUM_QUEUES);
  wire is_group_mark = (access_addr[15:10] == BLOCK_GROUP_MARK) && (access_index < NUM_GROUPS);
  wire is_pause = (access_addr[15:10] == BLOCK_PAUSE) && (access_index < PAUSE_WORDS);

  reg decode_valid_reg;
  reg decode_write_reg;
  reg decode_global_reg;
  reg decode_queue_count_reg;
  reg decode_queue_mark_reg;
  reg decode_group_mark_reg;
  reg decode_pause_reg;
  reg [WORD_W-1:0] decode_word_reg;
  reg [INDEX_W-1:0] decode_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      decode_valid_reg       <= 1'b0;
      decode_write_reg       <= 1'b0;
      decode_global_reg      <= 1'b0;
      decode_queue_count_reg <= 1'b0;
      decode_queue_mark_reg  <= 1'b0;
      decode_group_mark_reg  <= 1'b0;
      decode_pause_reg       <= 1'b0;
      decode_word_reg        <= {WORD_W{1'b0}};
      decode_index_reg       <= {INDEX_W{1'b0}};
    end else begin
      decode_valid_reg <= access_valid;
      if (access_valid) begin
        decode_write_reg       <= access_write && (access_wmask != 32'd0);
        decode_global_reg      <= is_global;
        decode_queue_count_reg <= is_queue_count;
        decode_queue_mark_reg  <= is_queue_mark;
        decode_group_mark_reg  <= is_group_mark;
        decode_pause_reg       <= is_pause;
        decode_word_reg        <= access_word;
        decode_index_reg       <= access_index;
      end
    end
  end

  wire                 write_go = decode_valid_reg && decode_write_reg;
  wire                 write_global = write_go && decode_global_reg;
  // Only the error and credit-overflow words take RW1C bits
  // verilator lint_off UNUSEDSIGNAL
  wire [         31:0] clear_bits = access_wdata & access_wmask;
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Sticky errors
  // ---------------------------------------------------------------------------
  reg                  invalid_seen_reg;
  reg                  commit_refused_reg;
  reg  [NUM_PORTS-1:0] credit_overflow_reg;
  reg  [          1:0] invalid_event_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      invalid_event_reg <= 2'b00;
    end else begin
      invalid_event_reg <= drop_valid & drop_invalid;
    end
  end

  // A flag raised in the cycle of its clearing write stays set, so no event is
  // lost to the clear.
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_refused_reg  <= 1'b0;
      invalid_seen_reg    <= 1'b0;
      credit_overflow_reg <= {NUM_PORTS{1'b0}};
    end else begin
      if (commit_refused) commit_refused_reg <= 1'b1;
      else if (write_global && decode_word_reg == WORD_ERROR && clear_bits[0])
        commit_refused_reg <= 1'b0;

      if (invalid_event_reg != 2'b00) invalid_seen_reg <= 1'b1;
      else if (write_global && decode_word_reg == WORD_ERROR && clear_bits[1])
        invalid_seen_reg <= 1'b0;

      if (write_global && decode_word_reg == WORD_CREDIT_OVERFLOW)
        credit_overflow_reg <= (credit_overflow_reg & ~clear_bits[NUM_PORTS-1:0]) |
            err_credit_overflow;
      else credit_overflow_reg <= credit_overflow_reg | err_credit_overflow;
    end
  end

  // ---------------------------------------------------------------------------
  // Invalid packet counter
  // ---------------------------------------------------------------------------
  reg [31:0] invalid_count_reg;
  wire [31:0] invalid_base = (write_global && decode_word_reg == WORD_INVALID_COUNT) ? 32'd0 :
      invalid_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      invalid_count_reg <= 32'd0;
    end else begin
      invalid_count_reg <= invalid_base + {31'd0, invalid_event_reg[0]} +
          {31'd0, invalid_event_reg[1]};
    end
  end

  // ---------------------------------------------------------------------------
  // Global watermarks
  // ---------------------------------------------------------------------------
  reg [COUNT_W-1:0] buffer_mark_reg;
  reg [COUNT_W-1:0] shared_mark_reg;
  reg [COUNT_W-1:0] headroom_mark_reg;
  reg [DCOUNT_W-1:0] desc_mark_reg;

  wire restart_buffer = write_global && (decode_word_reg == WORD_BUFFER_MARK);
  wire restart_shared = write_global && (decode_word_reg == WORD_SHARED_MARK);
  wire restart_headroom = write_global && (decode_word_reg == WORD_HEADROOM_MARK);
  wire restart_desc = write_global && (decode_word_reg == WORD_DESC_MARK);

  always @(posedge clk) begin
    if (!rst_n) begin
      buffer_mark_reg   <= {COUNT_W{1'b0}};
      shared_mark_reg   <= {COUNT_W{1'b0}};
      headroom_mark_reg <= {COUNT_W{1'b0}};
      desc_mark_reg     <= {DCOUNT_W{1'b0}};
    end else begin
      if (restart_buffer || obs_buffer_used > buffer_mark_reg) buffer_mark_reg <= obs_buffer_used;
      if (restart_shared || obs_shared_used > shared_mark_reg) shared_mark_reg <= obs_shared_used;
      if (restart_headroom || obs_headroom_used > headroom_mark_reg)
        headroom_mark_reg <= obs_headroom_used;
      if (restart_desc || obs_desc_used > desc_mark_reg) desc_mark_reg <= obs_desc_used;
    end
  end

  // ---------------------------------------------------------------------------
  // Queue and group watermarks
  // ---------------------------------------------------------------------------
  wire [NUM_QUEUES*COUNT_W-1:0] queue_mark;
  wire [NUM_GROUPS*TOTAL_W-1:0] group_mark;

  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      wire restart = write_go && decode_queue_mark_reg && (decode_index_reg == queue);
      wire [COUNT_W-1:0] count = obs_queue_count[queue*COUNT_W+:COUNT_W];
      reg [COUNT_W-1:0] mark_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          mark_reg <= {COUNT_W{1'b0}};
        end else if (restart || count > mark_reg) begin
          mark_reg <= count;
        end
      end

      assign queue_mark[queue*COUNT_W+:COUNT_W] = mark_reg;
    end
  endgenerate

  // The group total is registered ahead of its compare to keep the add and
  // the compare in separate cycles.
  genvar group;
  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : g_group
      wire restart = write_go && decode_group_mark_reg && (decode_index_reg == group);
      reg [TOTAL_W-1:0] total_reg;
      reg [TOTAL_W-1:0] mark_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          total_reg <= {TOTAL_W{1'b0}};
          mark_reg  <= {TOTAL_W{1'b0}};
        end else begin
          total_reg <= {1'b0, obs_group_shared[group*COUNT_W+:COUNT_W]} +
              {1'b0, obs_group_headroom[group*COUNT_W+:COUNT_W]};
          if (restart || total_reg > mark_reg) mark_reg <= total_reg;
        end
      end

      assign group_mark[group*TOTAL_W+:TOTAL_W] = mark_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read select
  // ---------------------------------------------------------------------------
  wire [      QUEUE_W-1:0] read_queue = decode_index_reg[QUEUE_W-1:0];
  wire [      GROUP_W-1:0] read_group = decode_index_reg[GROUP_W-1:0];
  wire [PAUSE_INDEX_W-1:0] read_pause = decode_index_reg[PAUSE_INDEX_W-1:0];
  wire [      PAUSE_W-1:0] pause_words = {{(PAUSE_W - NUM_GROUPS) {1'b0}}, pause_state};

  reg                      select_valid_reg;
  reg                      select_hit_reg;
  reg  [             31:0] select_global_reg;
  reg  [             31:0] select_array_reg;
  reg  [             31:0] global_word;

  always @(*) begin
    global_word = 32'd0;
    case (decode_word_reg)
      WORD_ID:              global_word = ID_VALUE;
      WORD_STATUS:          global_word[1:0] = {commit_busy, units_init_done};
      WORD_ERROR:           global_word[1:0] = {invalid_seen_reg, commit_refused_reg};
      WORD_CREDIT_OVERFLOW: global_word[NUM_PORTS-1:0] = credit_overflow_reg;
      WORD_FREE_CELLS:      global_word[COUNT_W-1:0] = obs_free_cells;
      WORD_BUFFER_USED:     global_word[COUNT_W-1:0] = obs_buffer_used;
      WORD_SHARED_USED:     global_word[COUNT_W-1:0] = obs_shared_used;
      WORD_HEADROOM_USED:   global_word[COUNT_W-1:0] = obs_headroom_used;
      WORD_DESC_USED:       global_word[DCOUNT_W-1:0] = obs_desc_used;
      WORD_INVALID_COUNT:   global_word = invalid_count_reg;
      WORD_BUFFER_MARK:     global_word[COUNT_W-1:0] = buffer_mark_reg;
      WORD_SHARED_MARK:     global_word[COUNT_W-1:0] = shared_mark_reg;
      WORD_HEADROOM_MARK:   global_word[COUNT_W-1:0] = headroom_mark_reg;
      WORD_DESC_MARK:       global_word[DCOUNT_W-1:0] = desc_mark_reg;
      default:              global_word = 32'd0;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      select_valid_reg <= 1'b0;
      select_hit_reg   <= 1'b0;
    end else begin
      select_valid_reg <= decode_valid_reg;
      select_hit_reg   <= decode_global_reg || decode_queue_count_reg || decode_queue_mark_reg ||
                          decode_group_mark_reg || decode_pause_reg;
    end
  end

  always @(posedge clk) begin
    select_global_reg <= decode_global_reg ? global_word : 32'd0;
    select_array_reg  <= 32'd0;
    if (decode_queue_count_reg)
      select_array_reg[COUNT_W-1:0] <= obs_queue_count[read_queue*COUNT_W+:COUNT_W];
    else if (decode_queue_mark_reg)
      select_array_reg[COUNT_W-1:0] <= queue_mark[read_queue*COUNT_W+:COUNT_W];
    else if (decode_group_mark_reg)
      select_array_reg[TOTAL_W-1:0] <= group_mark[read_group*TOTAL_W+:TOTAL_W];
    else if (decode_pause_reg) select_array_reg <= pause_words[read_pause*32+:32];
  end

  // ---------------------------------------------------------------------------
  // Access response
  // ---------------------------------------------------------------------------
  reg        resp_valid_reg;
  reg        resp_hit_reg;
  reg [31:0] resp_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_reg <= 1'b0;
      resp_hit_reg   <= 1'b0;
      resp_data_reg  <= 32'd0;
    end else begin
      resp_valid_reg <= select_valid_reg;
      resp_hit_reg   <= select_valid_reg && select_hit_reg;
      resp_data_reg  <= select_valid_reg ? (select_global_reg | select_array_reg) : 32'd0;
    end
  end

  assign resp_valid = resp_valid_reg;
  assign resp_hit   = resp_hit_reg;
  assign resp_data  = resp_data_reg;

endmodule
