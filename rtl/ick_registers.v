// =============================================================================
// ick_registers.v : register file, APB4 port and clock crossing
// =============================================================================
`include "ick_defs.vh"

module ick_registers #(
    `include "ick_params.vh"
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    pclk,
    input  wire                                    presetn,
    input  wire                                    s_apb_psel,
    input  wire                                    s_apb_penable,
    input  wire                                    s_apb_pwrite,
    input  wire [             `ICK_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [                            31:0] s_apb_pwdata,
    input  wire [                             3:0] s_apb_pstrb,
    input  wire [                             2:0] s_apb_pprot,
    output wire [                            31:0] s_apb_prdata,
    output wire                                    s_apb_pready,
    output wire                                    s_apb_pslverr,
    input  wire                                    units_init_done,
    output wire                                    init_done,
    output wire [         NUM_QUEUES*POLICY_W-1:0] cfg_policy,
    output wire [          NUM_QUEUES*ALPHA_W-1:0] cfg_alpha,
    output wire [          NUM_QUEUES*COUNT_W-1:0] cfg_min,
    output wire [          NUM_QUEUES*COUNT_W-1:0] cfg_max,
    output wire [                     COUNT_W-1:0] cfg_shared_size,
    output wire [                    DCOUNT_W-1:0] cfg_desc_reserve,
    output wire [                   NUM_PRIOS-1:0] cfg_lossless,
    output wire [           NUM_PRIOS*COUNT_W-1:0] cfg_group_limit,
    output wire [           NUM_PRIOS*COUNT_W-1:0] cfg_headroom_limit,
    output wire [           NUM_PRIOS*COUNT_W-1:0] cfg_xoff,
    output wire [           NUM_PRIOS*COUNT_W-1:0] cfg_xon,
    output wire [                     COUNT_W-1:0] cfg_headroom_size,
    output wire [                     COUNT_W-1:0] cfg_shared_xoff_margin,
    output wire [                     COUNT_W-1:0] cfg_shared_xon_margin,
    output wire [                    DCOUNT_W-1:0] cfg_desc_xoff_margin,
    output wire [                    DCOUNT_W-1:0] cfg_desc_xon_margin,
    output wire [          NUM_QUEUES*LEVEL_W-1:0] cfg_level,
    output wire [        NUM_QUEUES*QUANTUM_W-1:0] cfg_quantum,
    output wire [          NUM_PORTS*CREDIT_W-1:0] cfg_credit_limit,
    input  wire [                  `ICK_LANES-1:0] drop_valid,
    input  wire [                  `ICK_LANES-1:0] drop_invalid,
    input  wire [          `ICK_LANES*CLASS_W-1:0] drop_class,
    input  wire [`ICK_LANES*NUM_PORTS*CAUSE_W-1:0] drop_cause,
    input  wire [          NUM_QUEUES*COUNT_W-1:0] obs_queue_count,
    input  wire [                     COUNT_W-1:0] obs_shared_used,
    input  wire [                     COUNT_W-1:0] obs_buffer_used,
    input  wire [                    DCOUNT_W-1:0] obs_desc_used,
    input  wire [                     COUNT_W-1:0] obs_headroom_used,
    input  wire [          NUM_GROUPS*COUNT_W-1:0] obs_group_shared,
    input  wire [          NUM_GROUPS*COUNT_W-1:0] obs_group_headroom,
    input  wire [                     COUNT_W-1:0] obs_free_cells,
    input  wire [                  NUM_GROUPS-1:0] pause_state,
    input  wire [                   NUM_PORTS-1:0] err_credit_overflow
);

  // PPROT carries no meaning for this block
  // verilator lint_off UNUSEDSIGNAL
  wire [2:0] unused_pprot = s_apb_pprot;
  // verilator lint_on UNUSEDSIGNAL

  localparam NUM_TARGETS = 3;
  localparam REQUEST_W = `ICK_APB_ADDR_W + 32 + 4 + 1;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_SETTLE = 3'd1;
  localparam [STATE_W-1:0] ST_ISSUE = 3'd2;
  localparam [STATE_W-1:0] ST_WAIT = 3'd3;
  localparam [STATE_W-1:0] ST_DONE = 3'd4;

  // ---------------------------------------------------------------------------
  // APB domain
  // ---------------------------------------------------------------------------
  wire                       apb_req;
  wire [`ICK_APB_ADDR_W-1:0] apb_addr;
  wire [               31:0] apb_wdata;
  wire [                3:0] apb_strb;
  wire                       apb_write;
  reg                        ack_reg;
  reg                        active_reg;
  reg  [               31:0] rdata_reg;
  reg                        error_reg;

  ick_apb_slave #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) u_apb_slave (
      .pclk         (pclk),
      .presetn      (presetn),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .req          (apb_req),
      .req_addr     (apb_addr),
      .req_wdata    (apb_wdata),
      .req_strb     (apb_strb),
      .req_write    (apb_write),
      .core_ack     (ack_reg),
      .core_active  (active_reg),
      .core_rdata   (rdata_reg),
      .core_error   (error_reg)
  );

  // ---------------------------------------------------------------------------
  // Request synchronizers
  // ---------------------------------------------------------------------------
  // These stages carry no reset so that the responder below can keep
  // answering while rst_n is low, as the crossing must not hang on a core reset.
  wire                 req_sync;
  wire [REQUEST_W-1:0] request_sync;

  ick_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_sync_req (
      .clk  (clk),
      .rst_n(1'b1),
      .d    (apb_req),
      .q    (req_sync)
  );

  ick_sync #(
      .WIDTH (REQUEST_W),
      .STAGES(2)
  ) u_sync_request (
      .clk  (clk),
      .rst_n(1'b1),
      .d    ({apb_write, apb_strb, apb_wdata, apb_addr}),
      .q    (request_sync)
  );

  // ---------------------------------------------------------------------------
  // Core responder
  // ---------------------------------------------------------------------------
  reg [STATE_W-1:0] state_reg;
  reg access_valid_reg;
  reg access_write_reg;
  reg [`ICK_APB_ADDR_W-1:0] access_addr_reg;
  reg [31:0] access_wdata_reg;
  reg [31:0] access_wmask_reg;
  reg [NUM_TARGETS-1:0] pending_reg;
  reg hit_reg;
  reg [31:0] data_reg;

  wire [NUM_TARGETS-1:0] target_valid;
  wire [NUM_TARGETS-1:0] target_hit;
  wire [NUM_TARGETS*32-1:0] target_data;
  reg [31:0] target_data_any;

  integer target;
  always @(*) begin
    target_data_any = 32'd0;
    for (target = 0; target < NUM_TARGETS; target = target + 1) begin
      if (target_valid[target]) target_data_any = target_data_any | target_data[target*32+:32];
    end
  end

  wire [3:0] request_strb = request_sync[`ICK_APB_ADDR_W+32+:4];
  wire aligned = (access_addr_reg[1:0] == 2'b00);

  // In reset the responder answers every request with an error. A response
  // that is already up is held, as the APB side may be sampling it.
  always @(posedge clk) begin
    if (!rst_n) begin
      access_valid_reg <= 1'b0;
      pending_reg      <= {NUM_TARGETS{1'b0}};
      if (!req_sync) begin
        state_reg  <= ST_IDLE;
        ack_reg    <= 1'b0;
        active_reg <= 1'b0;
      end else begin
        state_reg  <= ST_DONE;
        ack_reg    <= 1'b1;
        active_reg <= 1'b1;
        if (!ack_reg) begin
          rdata_reg <= 32'd0;
          error_reg <= 1'b1;
        end
      end
    end else begin
      access_valid_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (req_sync) begin
            active_reg <= 1'b1;
            if (units_init_done) begin
              state_reg <= ST_SETTLE;
            end else begin
              state_reg <= ST_DONE;
              ack_reg   <= 1'b1;
              rdata_reg <= 32'd0;
              error_reg <= 1'b1;
            end
          end
        end
        ST_SETTLE: begin
          state_reg <= ST_ISSUE;
        end
        ST_ISSUE: begin
          if (aligned) begin
            state_reg        <= ST_WAIT;
            access_valid_reg <= 1'b1;
            pending_reg      <= {NUM_TARGETS{1'b1}};
          end else begin
            state_reg <= ST_DONE;
            ack_reg   <= 1'b1;
            rdata_reg <= 32'd0;
            error_reg <= 1'b1;
          end
        end
        ST_WAIT: begin
          pending_reg <= pending_reg & ~target_valid;
          if (pending_reg == {NUM_TARGETS{1'b0}}) begin
            state_reg <= ST_DONE;
            ack_reg   <= 1'b1;
            rdata_reg <= hit_reg && !access_write_reg ? data_reg : 32'd0;
            error_reg <= !hit_reg;
          end
        end
        default: begin
          if (!req_sync) begin
            state_reg  <= ST_IDLE;
            ack_reg    <= 1'b0;
            active_reg <= 1'b0;
          end
        end
      endcase
    end
  end

  // Request fields are taken a cycle after req_sync rises, once every bit of
  // the synchronized payload has settled.
  always @(posedge clk) begin
    if (state_reg == ST_SETTLE) begin
      access_write_reg <= request_sync[REQUEST_W-1];
      access_addr_reg <= request_sync[0+:`ICK_APB_ADDR_W];
      access_wdata_reg <= request_sync[`ICK_APB_ADDR_W+:32];
      access_wmask_reg <= {
        {8{request_strb[3]}}, {8{request_strb[2]}}, {8{request_strb[1]}}, {8{request_strb[0]}}
      };
    end
    if (state_reg == ST_ISSUE) begin
      hit_reg  <= 1'b0;
      data_reg <= 32'd0;
    end else if (state_reg == ST_WAIT) begin
      hit_reg  <= hit_reg | (|(target_valid & target_hit));
      data_reg <= data_reg | target_data_any;
    end
  end

  // ---------------------------------------------------------------------------
  // Register targets
  // ---------------------------------------------------------------------------
  wire commit_busy;
  wire commit_refused;

  ick_registers_config #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) u_config (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .access_valid          (access_valid_reg),
      .access_write          (access_write_reg),
      .access_addr           (access_addr_reg),
      .access_wdata          (access_wdata_reg),
      .access_wmask          (access_wmask_reg),
      .resp_valid            (target_valid[0]),
      .resp_hit              (target_hit[0]),
      .resp_data             (target_data[0+:32]),
      .commit_busy           (commit_busy),
      .commit_refused        (commit_refused),
      .cfg_policy            (cfg_policy),
      .cfg_alpha             (cfg_alpha),
      .cfg_min               (cfg_min),
      .cfg_max               (cfg_max),
      .cfg_shared_size       (cfg_shared_size),
      .cfg_desc_reserve      (cfg_desc_reserve),
      .cfg_lossless          (cfg_lossless),
      .cfg_group_limit       (cfg_group_limit),
      .cfg_headroom_limit    (cfg_headroom_limit),
      .cfg_xoff              (cfg_xoff),
      .cfg_xon               (cfg_xon),
      .cfg_headroom_size     (cfg_headroom_size),
      .cfg_shared_xoff_margin(cfg_shared_xoff_margin),
      .cfg_shared_xon_margin (cfg_shared_xon_margin),
      .cfg_desc_xoff_margin  (cfg_desc_xoff_margin),
      .cfg_desc_xon_margin   (cfg_desc_xon_margin),
      .cfg_level             (cfg_level),
      .cfg_quantum           (cfg_quantum),
      .cfg_credit_limit      (cfg_credit_limit)
  );

  ick_registers_monitor #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) u_monitor (
      .clk                (clk),
      .rst_n              (rst_n),
      .access_valid       (access_valid_reg),
      .access_write       (access_write_reg),
      .access_addr        (access_addr_reg),
      .access_wdata       (access_wdata_reg),
      .access_wmask       (access_wmask_reg),
      .resp_valid         (target_valid[1]),
      .resp_hit           (target_hit[1]),
      .resp_data          (target_data[32+:32]),
      .units_init_done    (units_init_done),
      .commit_busy        (commit_busy),
      .commit_refused     (commit_refused),
      .drop_valid         (drop_valid),
      .drop_invalid       (drop_invalid),
      .obs_queue_count    (obs_queue_count),
      .obs_shared_used    (obs_shared_used),
      .obs_buffer_used    (obs_buffer_used),
      .obs_desc_used      (obs_desc_used),
      .obs_headroom_used  (obs_headroom_used),
      .obs_group_shared   (obs_group_shared),
      .obs_group_headroom (obs_group_headroom),
      .obs_free_cells     (obs_free_cells),
      .pause_state        (pause_state),
      .err_credit_overflow(err_credit_overflow)
  );

  ick_registers_drops #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_CLASSES  (NUM_CLASSES),
      .NUM_CELLS    (NUM_CELLS),
      .MAX_PKT_CELLS(MAX_PKT_CELLS),
      .DESC_PER_POOL(DESC_PER_POOL)
  ) u_drops (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (init_done),
      .access_valid(access_valid_reg),
      .access_write(access_write_reg),
      .access_addr (access_addr_reg),
      .access_wmask(access_wmask_reg),
      .resp_valid  (target_valid[2]),
      .resp_hit    (target_hit[2]),
      .resp_data   (target_data[64+:32]),
      .drop_valid  (drop_valid),
      .drop_class  (drop_class),
      .drop_cause  (drop_cause)
  );

endmodule
