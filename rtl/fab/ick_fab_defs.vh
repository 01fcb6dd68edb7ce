// =============================================================================
// ick_fab_defs.vh : fabric interface encodings and field positions
// =============================================================================
`ifndef ICK_FAB_DEFS_VH
`define ICK_FAB_DEFS_VH

// ----------------------------------------------------------------------------
// Fixed geometry
// ----------------------------------------------------------------------------
`define ICK_FAB_LANES           2
`define ICK_FAB_BANKS           4
`define ICK_FAB_BANK_W          2
`define ICK_FAB_COUNT_W         16
`define ICK_FAB_BACKLOG_W       16
`define ICK_FAB_TIME_W          16
`define ICK_FAB_QUANTUM_W       8
`define ICK_FAB_WEIGHT_W        8
`define ICK_FAB_RATE_W          10
`define ICK_FAB_RATE_FRAC_W     8
`define ICK_FAB_DEPTH_W         16
`define ICK_FAB_COUNTER_W       32
`define ICK_FAB_APB_ADDR_W      16
`define ICK_FAB_TX_ROOM_W       4

// ----------------------------------------------------------------------------
// Message types
// ----------------------------------------------------------------------------
`define ICK_FAB_TYPE_W          2
`define ICK_FAB_TYPE_NONE       2'd0
`define ICK_FAB_TYPE_DATA       2'd1
`define ICK_FAB_TYPE_CREDIT     2'd2
`define ICK_FAB_TYPE_STATUS     2'd3

// ----------------------------------------------------------------------------
// Link word header, from bit 0
// ----------------------------------------------------------------------------
// type, then source node, then destination node; the body starts at
// HEADER_W = 2 + 2 * NODE_W (ick_fab_params.vh).
`define ICK_FAB_HDR_TYPE        0

// ----------------------------------------------------------------------------
// Body fields, from the first body bit
// ----------------------------------------------------------------------------
`define ICK_FAB_DATA_SEQ        0
`define ICK_FAB_DATA_EOP        16
`define ICK_FAB_DATA_PAYLOAD    17

`define ICK_FAB_CREDIT_LIMIT    0
`define ICK_FAB_CREDIT_BASE     16
`define ICK_FAB_CREDIT_ACK      32
`define ICK_FAB_CREDIT_RESYNC   33
`define ICK_FAB_CREDIT_BITS     34

`define ICK_FAB_STATUS_NUMBER   0
`define ICK_FAB_STATUS_SENT     16
`define ICK_FAB_STATUS_BACKLOG  32
`define ICK_FAB_STATUS_INIT     48
`define ICK_FAB_STATUS_BITS     49

// ----------------------------------------------------------------------------
// Sender flow states
// ----------------------------------------------------------------------------
`define ICK_FAB_TX_STATE_W      2
`define ICK_FAB_TX_DOWN         2'd0
`define ICK_FAB_TX_INIT         2'd1
`define ICK_FAB_TX_WAIT         2'd2
`define ICK_FAB_TX_UP           2'd3

// ----------------------------------------------------------------------------
// Transmit outcomes, one per lane
// ----------------------------------------------------------------------------
`define ICK_FAB_TX_EVENT_W      2
`define ICK_FAB_TX_SENT         2'd0
`define ICK_FAB_TX_NO_CREDIT    2'd1
`define ICK_FAB_TX_FLOW_DOWN    2'd2

// ----------------------------------------------------------------------------
// Receive drop causes, one per arrival
// ----------------------------------------------------------------------------
`define ICK_FAB_DROP_W          2
`define ICK_FAB_DROP_STALE      2'd0
`define ICK_FAB_DROP_DUPLICATE  2'd1
`define ICK_FAB_DROP_WINDOW     2'd2
`define ICK_FAB_DROP_FLOW_DOWN  2'd3

`endif
