// ============================================================================
// csh_regs_defs.vh
// Register file states and constants
// ============================================================================

// ----------------------------------------------------------------------------
// Controller states
// ----------------------------------------------------------------------------
localparam CSH_REGS_ST_W          = 4;
localparam CSH_REGS_ST_DISABLED   = 4'd0;
localparam CSH_REGS_ST_CHECK      = 4'd1;
localparam CSH_REGS_ST_WAIT_CQ    = 4'd2;
localparam CSH_REGS_ST_WAIT_SQ    = 4'd3;
localparam CSH_REGS_ST_WAIT_INIT  = 4'd4;
localparam CSH_REGS_ST_READY      = 4'd5;
localparam CSH_REGS_ST_FAILED     = 4'd6;
localparam CSH_REGS_ST_SHN_NORMAL = 4'd7;
localparam CSH_REGS_ST_SHN_ABRUPT = 4'd8;
localparam CSH_REGS_ST_SHN_DONE   = 4'd9;
localparam CSH_REGS_ST_DRAIN      = 4'd10;
localparam CSH_REGS_ST_WAIT_INV   = 4'd11;

// ----------------------------------------------------------------------------
// Write engine states
// ----------------------------------------------------------------------------
localparam CSH_REGS_WR_W          = 3;
localparam CSH_REGS_WR_IDLE       = 3'd0;
localparam CSH_REGS_WR_DB         = 3'd1;
localparam CSH_REGS_WR_MSIX_REQ   = 3'd2;
localparam CSH_REGS_WR_MSIX_WAIT  = 3'd3;
localparam CSH_REGS_WR_RESP       = 3'd4;

// ----------------------------------------------------------------------------
// Read engine states
// ----------------------------------------------------------------------------
localparam CSH_REGS_RD_W          = 3;
localparam CSH_REGS_RD_IDLE       = 3'd0;
localparam CSH_REGS_RD_DATA       = 3'd1;
localparam CSH_REGS_RD_MSIX_REQ   = 3'd2;
localparam CSH_REGS_RD_MSIX_WAIT  = 3'd3;
localparam CSH_REGS_RD_HOLD       = 3'd4;

// ----------------------------------------------------------------------------
// Doorbell pipeline states
// ----------------------------------------------------------------------------
localparam CSH_REGS_DB_W          = 3;
localparam CSH_REGS_DB_IDLE       = 3'd0;
localparam CSH_REGS_DB_READ       = 3'd1;
localparam CSH_REGS_DB_WAIT       = 3'd2;
localparam CSH_REGS_DB_CHECK      = 3'd3;
localparam CSH_REGS_DB_APPLY      = 3'd4;
localparam CSH_REGS_DB_SEND       = 3'd5;
localparam CSH_REGS_DB_VERDICT    = 3'd6;

// ----------------------------------------------------------------------------
// Drain and events
// ----------------------------------------------------------------------------
// The idle inputs must hold together for this many cycles, which also covers
// the registered handoffs between units right after fetching stops.
localparam CSH_REGS_IDLE_HOLD     = 4;
localparam CSH_REGS_IDLE_HOLD_W   = 3;
localparam CSH_REGS_EVT_CODES     = 7;

// ----------------------------------------------------------------------------
// BAR0 words, doorbell value and admin queue attributes
// ----------------------------------------------------------------------------
localparam CSH_REGS_WORD_LSB      = 2;
localparam CSH_REGS_DB_VALUE_W    = 16;
localparam CSH_REGS_ADMIN_QID     = 6'd0;
localparam CSH_REGS_ADMIN_IV      = 6'd0;
localparam CSH_REGS_ADMIN_IEN     = 1'b1;
localparam CSH_REGS_ADMIN_CD      = 1'b1;
