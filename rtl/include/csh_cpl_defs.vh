// ============================================================================
// csh_cpl_defs.vh
// Completion engine record layout and sizes
// ============================================================================

// ----------------------------------------------------------------------------
// Completion record row
// ----------------------------------------------------------------------------
localparam CSH_CPL_REC_DW0_LSB    = 0;
localparam CSH_CPL_REC_DW1_LSB    = 32;
localparam CSH_CPL_REC_CID_LSB    = 64;
localparam CSH_CPL_REC_STATUS_LSB = 80;
localparam CSH_CPL_REC_SQID_LSB   = 95;
localparam CSH_CPL_REC_NEXT_LSB   = 101;
localparam CSH_CPL_REC_W          = 109;

// ----------------------------------------------------------------------------
// CQ attribute copy row
// ----------------------------------------------------------------------------
localparam CSH_CPL_ATTR_BASE_LSB  = 0;
localparam CSH_CPL_ATTR_SIZE_LSB  = 52;
localparam CSH_CPL_ATTR_W         = 64;

// ----------------------------------------------------------------------------
// Record append states
// ----------------------------------------------------------------------------
localparam CSH_CPL_AP_W           = 2;
localparam CSH_CPL_AP_IDLE        = 2'd0;
localparam CSH_CPL_AP_READ        = 2'd1;
localparam CSH_CPL_AP_LINK        = 2'd2;

// ----------------------------------------------------------------------------
// Queues
// ----------------------------------------------------------------------------
localparam CSH_CPL_IRQ_DEPTH      = 8;
localparam CSH_CPL_IRQ_CNT_W      = 4;
localparam CSH_CPL_QID_SPAN       = 64;
localparam CSH_CPL_ADDR_OFS_W     = 12;
localparam CSH_CPL_CQE_SHIFT      = 4;
