// ============================================================================
// csh_msg.vh
// Message codes and row layouts shared between units
// ============================================================================

// ----------------------------------------------------------------------------
// Queue attribute row (csh_qctx, one row per queue ID)
// ----------------------------------------------------------------------------
localparam CSH_QROW_W            = 256;
localparam CSH_QROW_SQ_BASE_LSB  = 0;
localparam CSH_QROW_SQ_BASE_W    = 52;
localparam CSH_QROW_SQ_SIZE_LSB  = 52;
localparam CSH_QROW_SQ_CQID_LSB  = 64;
localparam CSH_QROW_SQ_PRIO_LSB  = 70;
localparam CSH_QROW_SQ_PRIO_W    = 2;
localparam CSH_QROW_CQ_BASE_LSB  = 72;
localparam CSH_QROW_CQ_BASE_W    = 52;
localparam CSH_QROW_CQ_SIZE_LSB  = 124;
localparam CSH_QROW_CQ_IV_LSB    = 136;
localparam CSH_QROW_CQ_IEN_BIT   = 142;
localparam CSH_QROW_CQ_THR_LSB   = 143;
localparam CSH_QROW_CQ_THR_W     = 8;
localparam CSH_QROW_CQ_TIME_LSB  = 151;
localparam CSH_QROW_CQ_TIME_W    = 8;
localparam CSH_QROW_CQ_CD_BIT    = 159;

// ----------------------------------------------------------------------------
// SQ priority classes
// ----------------------------------------------------------------------------
localparam CSH_PRIO_URGENT       = 2'd0;
localparam CSH_PRIO_HIGH         = 2'd1;
localparam CSH_PRIO_MEDIUM       = 2'd2;
localparam CSH_PRIO_LOW          = 2'd3;

// ----------------------------------------------------------------------------
// Queue primitives (regs and fw into csh_qctx) and their events
// ----------------------------------------------------------------------------
localparam CSH_QOP_W             = 3;
localparam CSH_QOP_CREATE_SQ     = 3'd0;
localparam CSH_QOP_CREATE_CQ     = 3'd1;
localparam CSH_QOP_DELETE_SQ     = 3'd2;
localparam CSH_QOP_DELETE_CQ     = 3'd3;
localparam CSH_QOP_SET_AGG       = 3'd4;
localparam CSH_QOP_INVALIDATE    = 3'd5;
localparam CSH_QOP_DELETE_START  = 3'd6;

localparam CSH_QRES_W            = 2;
localparam CSH_QRES_OK           = 2'd0;
localparam CSH_QRES_REFUSED      = 2'd1;
localparam CSH_QRES_BAD_QID      = 2'd2;

// ----------------------------------------------------------------------------
// Host read response cookies
// ----------------------------------------------------------------------------
// A PRP list read carries its context in the low CSH_CTX_W bits of the
// cookie, which the DMA reports with a PRP_LIST error.
localparam CSH_COOKIE_W          = 10;
localparam CSH_RD_BEATS_W        = 5;
localparam CSH_BEAT_IDX_W        = 4;

// ----------------------------------------------------------------------------
// Chunk direction
// ----------------------------------------------------------------------------
localparam CSH_DIR_TO_HOST       = 1'b0;
localparam CSH_DIR_FROM_HOST     = 1'b1;

// ----------------------------------------------------------------------------
// Error capture kinds (csh_dma to csh_fw)
// ----------------------------------------------------------------------------
localparam CSH_ERRK_W            = 3;
localparam CSH_ERRK_SQ_FETCH     = 3'd0;
localparam CSH_ERRK_PRP_LIST     = 3'd1;
localparam CSH_ERRK_DATA_READ    = 3'd2;
localparam CSH_ERRK_DATA_WRITE   = 3'd3;
localparam CSH_ERRK_CQ_WRITE     = 3'd4;
localparam CSH_ERRK_MSIX_WRITE   = 3'd5;
localparam CSH_ERRK_BUF_READ     = 3'd6;
localparam CSH_ERRK_BUF_WRITE    = 3'd7;

// ----------------------------------------------------------------------------
// Back-end abort kinds
// ----------------------------------------------------------------------------
localparam CSH_ABK_W             = 2;
localparam CSH_ABK_CID           = 2'd0;
localparam CSH_ABK_SQ            = 2'd1;
localparam CSH_ABK_ALL           = 2'd2;
localparam CSH_ABK_FENCE         = 2'd3;

// ----------------------------------------------------------------------------
// Abort slot results (csh_cmd to csh_fw)
// ----------------------------------------------------------------------------
localparam CSH_ABRES_NORMAL      = 1'b0;
localparam CSH_ABRES_ABORTED     = 1'b1;

// ----------------------------------------------------------------------------
// Doorbell error reasons (csh_regs to csh_fw)
// ----------------------------------------------------------------------------
localparam CSH_DBERR_W           = 2;
localparam CSH_DBERR_ABSENT      = 2'd0;
localparam CSH_DBERR_SIZE        = 2'd1;
localparam CSH_DBERR_BEYOND      = 2'd2;
localparam CSH_DBERR_NOT_READY   = 2'd3;

// ----------------------------------------------------------------------------
// Controller events (csh_regs to csh_fw)
// ----------------------------------------------------------------------------
localparam CSH_CEVT_W            = 3;
localparam CSH_CEVT_ENABLE       = 3'd0;
localparam CSH_CEVT_DISABLE      = 3'd1;
localparam CSH_CEVT_SHN_NORMAL   = 3'd2;
localparam CSH_CEVT_SHN_ABRUPT   = 3'd3;
localparam CSH_CEVT_BAD_CONFIG   = 3'd4;
localparam CSH_CEVT_FATAL        = 3'd5;
localparam CSH_CEVT_DISABLED     = 3'd6;
