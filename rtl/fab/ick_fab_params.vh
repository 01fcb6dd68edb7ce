// =============================================================================
// ick_fab_params.vh : fabric interface sizes and derived widths
// =============================================================================
// Included as the parameter list of every fabric unit. Only the first four
// are set by an instance; the others follow from them.
parameter NUM_NODES  = 32,
parameter NUM_LINKS  = 4,
parameter WINDOW     = 256,
parameter DATA_W     = 32,
parameter NODE_W     = (NUM_NODES > 1) ? $clog2(NUM_NODES) : 1,
parameter LINK_ID_W  = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1,
parameter WINDOW_W   = $clog2(WINDOW),
parameter OCC_W      = WINDOW_W + 1,
parameter COUNT_W    = `ICK_FAB_COUNT_W,
parameter BACKLOG_W  = `ICK_FAB_BACKLOG_W,
parameter TIME_W     = `ICK_FAB_TIME_W,
parameter QUANTUM_W  = `ICK_FAB_QUANTUM_W,
parameter WEIGHT_W   = `ICK_FAB_WEIGHT_W,
parameter RATE_W     = `ICK_FAB_RATE_W,
parameter DEPTH_W    = `ICK_FAB_DEPTH_W,
parameter HEADER_W   = `ICK_FAB_TYPE_W + 2 * NODE_W,
parameter DATA_BITS  = `ICK_FAB_DATA_PAYLOAD + DATA_W,
parameter BODY_W     = (DATA_BITS > `ICK_FAB_STATUS_BITS) ? DATA_BITS : `ICK_FAB_STATUS_BITS,
parameter LINK_W     = HEADER_W + BODY_W
