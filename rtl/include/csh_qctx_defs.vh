// ============================================================================
// csh_qctx_defs.vh
// Queue context states and sizes
// ============================================================================

// ----------------------------------------------------------------------------
// Primitive engine states
// ----------------------------------------------------------------------------
localparam CSH_QCTX_ST_W          = 3;
localparam CSH_QCTX_ST_IDLE       = 3'd0;
localparam CSH_QCTX_ST_CHECK      = 3'd1;
localparam CSH_QCTX_ST_READ       = 3'd2;
localparam CSH_QCTX_ST_MERGE      = 3'd3;
localparam CSH_QCTX_ST_WRITE      = 3'd4;
localparam CSH_QCTX_ST_COMMIT     = 3'd5;
localparam CSH_QCTX_ST_SETTLE     = 3'd6;
localparam CSH_QCTX_ST_DRAIN      = 3'd7;

// ----------------------------------------------------------------------------
// Primitive clients
// ----------------------------------------------------------------------------
localparam CSH_QCTX_PRIM_CLIENTS  = 2;
localparam CSH_QCTX_PRIM_REGS     = 0;
localparam CSH_QCTX_PRIM_FW       = 1;

// ----------------------------------------------------------------------------
// Read port clients
// ----------------------------------------------------------------------------
localparam CSH_QCTX_RD_CLIENTS    = 4;
localparam CSH_QCTX_RD_REGS       = 0;
localparam CSH_QCTX_RD_FETCH      = 1;
localparam CSH_QCTX_RD_CPL        = 2;
localparam CSH_QCTX_RD_IRQ        = 3;

// ----------------------------------------------------------------------------
// Attribute RAM
// ----------------------------------------------------------------------------
localparam CSH_QCTX_MACRO_DEPTH   = 64;
localparam CSH_QCTX_FLOP_DEPTH    = 16;
localparam CSH_QCTX_FLOP_QUEUES   = 16;

// ----------------------------------------------------------------------------
// Delete settle time
// ----------------------------------------------------------------------------
// fetch_sq_idle is ignored for this many cycles after the deleting bit rises,
// because a fetch issued in that cycle raises its in-flight count one cycle
// later.
localparam CSH_QCTX_SETTLE_CYCLES = 2;
localparam CSH_QCTX_SETTLE_W      = 2;
