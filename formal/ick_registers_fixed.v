// =============================================================================
// ick_registers_fixed.v : register unit held at its reset configuration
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

  // ---------------------------------------------------------------------------
  // Reset values of the register map
  // ---------------------------------------------------------------------------
  localparam [POLICY_W-1:0]  POLICY       = `ICK_POLICY_SHARING;
  localparam [ALPHA_W-1:0]   ALPHA        = `ICK_ALPHA_ONE;
  localparam [COUNT_W-1:0]   ALL_CELLS    = NUM_CELLS;
  localparam [COUNT_W-1:0]   NO_CELLS     = {COUNT_W{1'b0}};
  localparam [DCOUNT_W-1:0]  NO_DESCS     = {DCOUNT_W{1'b0}};
  localparam [LEVEL_W-1:0]   LEVEL        = {LEVEL_W{1'b0}};
`ifdef ICK_CORE_QUANTUM_LONGEST
  // A quantum of one longest packet takes a deficit to zero or below after
  // most packets, which the reset quantum reaches only after 64 cells of a
  // port. It is also the smallest quantum under the dequeue bound.
  localparam [QUANTUM_W-1:0] QUANTUM      = MAX_PKT_CELLS[QUANTUM_W-1:0];
`elsif ICK_CORE_QUANTUM_ONE
  // A quantum of one cell leaves a deficit as low as 1 - MAX_PKT_CELLS, so a
  // queue becomes eligible again only after several refills.
  localparam [QUANTUM_W-1:0] QUANTUM      = 8'h01;
`else
  localparam [QUANTUM_W-1:0] QUANTUM      = 8'h40;
`endif
  localparam [CREDIT_W-1:0]  CREDIT_LIMIT = 8'd32;

  // ---------------------------------------------------------------------------
  // Idle APB port
  // ---------------------------------------------------------------------------
  assign s_apb_prdata  = 32'd0;
  assign s_apb_pready  = 1'b1;
  assign s_apb_pslverr = 1'b0;

  // The drop-counter sweep is gone, so the other units end initialization.
  assign init_done = 1'b1;

  // ---------------------------------------------------------------------------
  // Active configuration
  // ---------------------------------------------------------------------------
  assign cfg_policy             = {NUM_QUEUES{POLICY}};
  assign cfg_alpha              = {NUM_QUEUES{ALPHA}};
  assign cfg_min                = {NUM_QUEUES{NO_CELLS}};
  assign cfg_max                = {NUM_QUEUES{ALL_CELLS}};
  assign cfg_shared_size        = ALL_CELLS;
  assign cfg_desc_reserve       = NO_DESCS;
  assign cfg_lossless           = {NUM_PRIOS{1'b0}};
  assign cfg_group_limit        = {NUM_PRIOS{ALL_CELLS}};
  assign cfg_headroom_limit     = {NUM_PRIOS{NO_CELLS}};
  assign cfg_xoff               = {NUM_PRIOS{ALL_CELLS}};
  assign cfg_xon                = {NUM_PRIOS{ALL_CELLS}};
  assign cfg_headroom_size      = NO_CELLS;
  assign cfg_shared_xoff_margin = NO_CELLS;
  assign cfg_shared_xon_margin  = NO_CELLS;
  assign cfg_desc_xoff_margin   = NO_DESCS;
  assign cfg_desc_xon_margin    = NO_DESCS;
  assign cfg_level              = {NUM_QUEUES{LEVEL}};
  assign cfg_quantum            = {NUM_QUEUES{QUANTUM}};
  assign cfg_credit_limit       = {NUM_PORTS{CREDIT_LIMIT}};

endmodule
