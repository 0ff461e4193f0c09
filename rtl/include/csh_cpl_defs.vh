// ============================================================================
// csh_cpl_defs.vh
// Completion engine row layouts, operations and sizes
// ============================================================================

// ----------------------------------------------------------------------------
// Completion record row
// ----------------------------------------------------------------------------
localparam CSH_CPL_REC_DW0_LSB     = 0;
localparam CSH_CPL_REC_DW1_LSB     = 32;
localparam CSH_CPL_REC_CID_LSB     = 64;
localparam CSH_CPL_REC_STATUS_LSB  = 80;
localparam CSH_CPL_REC_W           = 95;

// ----------------------------------------------------------------------------
// SQ row
// ----------------------------------------------------------------------------
localparam CSH_CPL_SQ_LHEAD_LSB    = 0;
localparam CSH_CPL_SQ_LTAIL_LSB    = 8;
localparam CSH_CPL_SQ_HEAD_LSB     = 16;
localparam CSH_CPL_SQ_CQID_LSB     = 28;
localparam CSH_CPL_SQ_SIZE_LSB     = 34;
localparam CSH_CPL_SQ_W            = 46;

// ----------------------------------------------------------------------------
// CQ row
// ----------------------------------------------------------------------------
localparam CSH_CPL_CQ_TAIL_LSB     = 0;
localparam CSH_CPL_CQ_PHASE_BIT    = 12;
localparam CSH_CPL_CQ_HEAD_LSB     = 13;
localparam CSH_CPL_CQ_W            = 25;

// ----------------------------------------------------------------------------
// CQ attribute copy row
// ----------------------------------------------------------------------------
localparam CSH_CPL_ATTR_BASE_LSB   = 0;
localparam CSH_CPL_ATTR_SIZE_LSB   = 52;
localparam CSH_CPL_ATTR_W          = 64;

// ----------------------------------------------------------------------------
// Row pipeline operations
// ----------------------------------------------------------------------------
localparam CSH_CPL_OP_W            = 2;
localparam CSH_CPL_OP_LINK         = 2'd0;
localparam CSH_CPL_OP_POST         = 2'd1;
localparam CSH_CPL_OP_DB           = 2'd2;
localparam CSH_CPL_OP_SETUP        = 2'd3;

// ----------------------------------------------------------------------------
// Queues
// ----------------------------------------------------------------------------
localparam CSH_CPL_OUT_DEPTH       = 2;
localparam CSH_CPL_OUT_CNT_W       = 2;
localparam CSH_CPL_IRQ_DEPTH       = 8;
localparam CSH_CPL_IRQ_CNT_W       = 4;
localparam CSH_CPL_QID_SPAN        = 64;
localparam CSH_CPL_ADDR_OFS_W      = 12;
localparam CSH_CPL_CQE_SHIFT       = 4;
