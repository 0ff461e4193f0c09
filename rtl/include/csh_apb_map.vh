// ============================================================================
// csh_apb_map.vh
// Firmware APB register offsets and fields
// ============================================================================

// ----------------------------------------------------------------------------
// Identification and controller state
// ----------------------------------------------------------------------------
localparam [11:0] CSH_APB_ID                   = 12'h000;
localparam [11:0] CSH_APB_HWSTAT               = 12'h004;
localparam [11:0] CSH_APB_CC                   = 12'h008;
localparam [11:0] CSH_APB_EVT_STATUS           = 12'h010;
localparam [11:0] CSH_APB_EVT_ENABLE           = 12'h014;
localparam [11:0] CSH_APB_SHN_ACK              = 12'h018;
localparam [11:0] CSH_APB_ARB                  = 12'h020;
localparam [11:0] CSH_APB_AGG_TICK             = 12'h024;

localparam [31:0] CSH_APB_ID_VAL               = 32'h4353_0100;

localparam        CSH_APB_HWSTAT_STATE_LSB     = 0;
localparam        CSH_APB_HWSTAT_STATE_W       = 3;

localparam        CSH_APB_SHN_ACK_LSB          = 0;
localparam        CSH_APB_SHN_ACK_W            = 1;

// ----------------------------------------------------------------------------
// Controller state codes
// ----------------------------------------------------------------------------
localparam [2:0]  CSH_APB_STATE_DISABLED       = 3'd0;
localparam [2:0]  CSH_APB_STATE_READY          = 3'd1;
localparam [2:0]  CSH_APB_STATE_DISABLING      = 3'd2;
localparam [2:0]  CSH_APB_STATE_SHN_NORMAL     = 3'd3;
localparam [2:0]  CSH_APB_STATE_SHN_ABRUPT     = 3'd4;
localparam [2:0]  CSH_APB_STATE_FAILED         = 3'd5;

// ----------------------------------------------------------------------------
// Event bits
// ----------------------------------------------------------------------------
// MBOX and DMA_RET follow the FIFO levels and ignore writes. Every other bit
// is sticky and cleared by writing one.
localparam        CSH_APB_EVT_MBOX             = 0;
localparam        CSH_APB_EVT_DMA_RET          = 1;
localparam        CSH_APB_EVT_QOP_DONE         = 2;
localparam        CSH_APB_EVT_DB_ERR           = 3;
localparam        CSH_APB_EVT_XFER_ERR         = 4;
localparam        CSH_APB_EVT_FWCPL_DROP       = 5;
localparam        CSH_APB_EVT_ENABLED          = 6;
localparam        CSH_APB_EVT_DISABLING        = 7;
localparam        CSH_APB_EVT_SHN_NORMAL       = 8;
localparam        CSH_APB_EVT_SHN_ABRUPT       = 9;
localparam        CSH_APB_EVT_BAD_CONFIG       = 10;
localparam        CSH_APB_EVT_FATAL            = 11;
localparam        CSH_APB_EVT_DISABLED         = 12;
localparam        CSH_APB_EVT_ABORT            = 13;
localparam        CSH_APB_EVT_W                = 14;
localparam [31:0] CSH_APB_EVT_LEVEL_MASK       = 32'h0000_0003;
localparam [31:0] CSH_APB_EVT_W1C_MASK         = 32'h0000_3FFC;

// ----------------------------------------------------------------------------
// Arbitration and aggregation tick
// ----------------------------------------------------------------------------
localparam        CSH_APB_ARB_AB_LSB           = 0;
localparam        CSH_APB_ARB_AB_W             = 3;
localparam        CSH_APB_ARB_LPW_LSB          = 8;
localparam        CSH_APB_ARB_LPW_W            = 8;
localparam        CSH_APB_ARB_MPW_LSB          = 16;
localparam        CSH_APB_ARB_MPW_W            = 8;
localparam        CSH_APB_ARB_HPW_LSB          = 24;
localparam        CSH_APB_ARB_HPW_W            = 8;
localparam [31:0] CSH_APB_ARB_RESET            = 32'h0000_0000;
localparam [2:0]  CSH_APB_ARB_AB_NO_LIMIT      = 3'b111;

// A tick of 32,000 cycles is 100 us at 320 MHz, the unit of the NVMe
// aggregation time.
localparam        CSH_APB_AGG_TICK_LSB         = 0;
localparam        CSH_APB_AGG_TICK_W           = 16;
localparam [31:0] CSH_APB_AGG_TICK_RESET       = 32'd32000;

// ----------------------------------------------------------------------------
// Doorbell error capture
// ----------------------------------------------------------------------------
localparam [11:0] CSH_APB_DBERR_INFO           = 12'h030;
localparam [11:0] CSH_APB_DBERR_VALUE          = 12'h034;

localparam        CSH_APB_DBERR_QID_LSB        = 0;
localparam        CSH_APB_DBERR_QID_W          = 6;
localparam        CSH_APB_DBERR_SQ_LSB         = 12;
localparam        CSH_APB_DBERR_SQ_W           = 1;
localparam        CSH_APB_DBERR_REASON_LSB     = 16;
localparam        CSH_APB_DBERR_REASON_W       = 2;
localparam        CSH_APB_DBERR_OVERFLOW_LSB   = 31;
localparam        CSH_APB_DBERR_OVERFLOW_W     = 1;

localparam [1:0]  CSH_APB_DBERR_ABSENT         = 2'd0;
localparam [1:0]  CSH_APB_DBERR_SIZE           = 2'd1;
localparam [1:0]  CSH_APB_DBERR_BEYOND         = 2'd2;
localparam [1:0]  CSH_APB_DBERR_NOT_READY      = 2'd3;

// ----------------------------------------------------------------------------
// Transfer error capture
// ----------------------------------------------------------------------------
localparam [11:0] CSH_APB_ERR_INFO             = 12'h040;
localparam [11:0] CSH_APB_ERR_ADDR_LO          = 12'h044;
localparam [11:0] CSH_APB_ERR_ADDR_HI          = 12'h048;

localparam        CSH_APB_ERR_KIND_LSB         = 0;
localparam        CSH_APB_ERR_KIND_W           = 3;
localparam        CSH_APB_ERR_BUF_LSB          = 4;
localparam        CSH_APB_ERR_BUF_W            = 1;
localparam        CSH_APB_ERR_RESP_LSB         = 6;
localparam        CSH_APB_ERR_RESP_W           = 2;
localparam        CSH_APB_ERR_CTX_LSB          = 8;
localparam        CSH_APB_ERR_CTX_W            = 8;
localparam        CSH_APB_ERR_OVERFLOW_LSB     = 31;
localparam        CSH_APB_ERR_OVERFLOW_W       = 1;

localparam [2:0]  CSH_APB_ERR_SQ_FETCH         = 3'd0;
localparam [2:0]  CSH_APB_ERR_PRP_LIST         = 3'd1;
localparam [2:0]  CSH_APB_ERR_DATA_READ        = 3'd2;
localparam [2:0]  CSH_APB_ERR_DATA_WRITE       = 3'd3;
localparam [2:0]  CSH_APB_ERR_CQ_WRITE         = 3'd4;
localparam [2:0]  CSH_APB_ERR_MSIX_WRITE       = 3'd5;
localparam [2:0]  CSH_APB_ERR_BUF_READ         = 3'd6;
localparam [2:0]  CSH_APB_ERR_BUF_WRITE        = 3'd7;

// ----------------------------------------------------------------------------
// Queue primitives
// ----------------------------------------------------------------------------
localparam [11:0] CSH_APB_QOP_BASE_LO          = 12'h060;
localparam [11:0] CSH_APB_QOP_BASE_HI          = 12'h064;
localparam [11:0] CSH_APB_QOP_SIZE             = 12'h068;
localparam [11:0] CSH_APB_QOP_ATTR             = 12'h06C;
localparam [11:0] CSH_APB_QOP_AGG              = 12'h070;
localparam [11:0] CSH_APB_QOP_CTRL             = 12'h074;
localparam [11:0] CSH_APB_QOP_STATUS           = 12'h078;

localparam [31:0] CSH_APB_QOP_BASE_LO_WMASK    = 32'hFFFF_F000;
localparam        CSH_APB_QOP_SIZE_LSB         = 0;
localparam        CSH_APB_QOP_SIZE_W           = 12;
localparam        CSH_APB_QOP_CQID_LSB         = 0;
localparam        CSH_APB_QOP_CQID_W           = 6;
localparam        CSH_APB_QOP_QPRIO_LSB        = 8;
localparam        CSH_APB_QOP_QPRIO_W          = 2;
localparam        CSH_APB_QOP_IV_LSB           = 16;
localparam        CSH_APB_QOP_IV_W             = 6;
localparam        CSH_APB_QOP_IEN_LSB          = 24;
localparam        CSH_APB_QOP_IEN_W            = 1;
localparam        CSH_APB_QOP_THR_LSB          = 0;
localparam        CSH_APB_QOP_THR_W            = 8;
localparam        CSH_APB_QOP_TIME_LSB         = 8;
localparam        CSH_APB_QOP_TIME_W           = 8;
localparam        CSH_APB_QOP_CD_LSB           = 16;
localparam        CSH_APB_QOP_CD_W             = 1;
localparam        CSH_APB_QOP_OP_LSB           = 0;
localparam        CSH_APB_QOP_OP_W             = 3;
localparam        CSH_APB_QOP_QID_LSB          = 8;
localparam        CSH_APB_QOP_QID_W            = 6;
localparam        CSH_APB_QOP_GO_LSB           = 31;
localparam        CSH_APB_QOP_GO_W             = 1;
localparam        CSH_APB_QOP_BUSY_LSB         = 0;
localparam        CSH_APB_QOP_BUSY_W           = 1;
localparam        CSH_APB_QOP_RESULT_LSB       = 8;
localparam        CSH_APB_QOP_RESULT_W         = 2;

localparam [2:0]  CSH_APB_QOP_CREATE_SQ        = 3'd0;
localparam [2:0]  CSH_APB_QOP_CREATE_CQ        = 3'd1;
localparam [2:0]  CSH_APB_QOP_DELETE_SQ        = 3'd2;
localparam [2:0]  CSH_APB_QOP_DELETE_CQ        = 3'd3;
localparam [2:0]  CSH_APB_QOP_SET_AGG          = 3'd4;

localparam [1:0]  CSH_APB_QOP_OK               = 2'd0;
localparam [1:0]  CSH_APB_QOP_REFUSED          = 2'd1;
localparam [1:0]  CSH_APB_QOP_BAD_QID          = 2'd2;

localparam [1:0]  CSH_APB_QPRIO_URGENT         = 2'd0;
localparam [1:0]  CSH_APB_QPRIO_HIGH           = 2'd1;
localparam [1:0]  CSH_APB_QPRIO_MEDIUM         = 2'd2;
localparam [1:0]  CSH_APB_QPRIO_LOW            = 2'd3;

// ----------------------------------------------------------------------------
// Namespace table
// ----------------------------------------------------------------------------
localparam [11:0] CSH_APB_NS_BASE              = 12'h080;
localparam        CSH_APB_NS_STRIDE            = 16;
localparam        CSH_APB_NS_CFG               = 0;
localparam        CSH_APB_NS_NSZE_LO           = 4;
localparam        CSH_APB_NS_NSZE_HI           = 8;

localparam        CSH_APB_NS_ACTIVE_LSB        = 0;
localparam        CSH_APB_NS_ACTIVE_W          = 1;
localparam        CSH_APB_NS_LBA4K_LSB         = 4;
localparam        CSH_APB_NS_LBA4K_W           = 1;

// ----------------------------------------------------------------------------
// Mailbox
// ----------------------------------------------------------------------------
localparam [11:0] CSH_APB_MBOX_COUNT           = 12'h200;
localparam [11:0] CSH_APB_MBOX_INFO            = 12'h204;
localparam [11:0] CSH_APB_MBOX_POP             = 12'h208;
localparam [11:0] CSH_APB_MBOX_SQE             = 12'h240;
localparam        CSH_APB_MBOX_SQE_DWORDS      = 16;
localparam        CSH_APB_MBOX_DEPTH           = 16;

localparam        CSH_APB_MBOX_COUNT_LSB       = 0;
localparam        CSH_APB_MBOX_COUNT_W         = 5;
localparam        CSH_APB_MBOX_CTX_LSB         = 0;
localparam        CSH_APB_MBOX_CTX_W           = 8;
localparam        CSH_APB_MBOX_SQID_LSB        = 8;
localparam        CSH_APB_MBOX_SQID_W          = 6;
localparam        CSH_APB_MBOX_SEQ_LSB         = 16;
localparam        CSH_APB_MBOX_SEQ_W           = 16;
localparam        CSH_APB_MBOX_POP_LSB         = 0;
localparam        CSH_APB_MBOX_POP_W           = 1;

// ----------------------------------------------------------------------------
// Firmware completion
// ----------------------------------------------------------------------------
localparam [11:0] CSH_APB_FWCPL_CTX            = 12'h300;
localparam [11:0] CSH_APB_FWCPL_STATUS         = 12'h304;
localparam [11:0] CSH_APB_FWCPL_DW0            = 12'h308;
localparam [11:0] CSH_APB_FWCPL_DW1            = 12'h30C;
localparam [11:0] CSH_APB_FWCPL_NDMA           = 12'h310;
localparam [11:0] CSH_APB_FWCPL_CTRL           = 12'h314;

localparam        CSH_APB_FWCPL_CTX_LSB        = 0;
localparam        CSH_APB_FWCPL_CTX_W          = 8;
localparam        CSH_APB_FWCPL_STATUS_LSB     = 0;
localparam        CSH_APB_FWCPL_STATUS_W       = 15;
localparam        CSH_APB_FWCPL_NDMA_LSB       = 0;
localparam        CSH_APB_FWCPL_NDMA_W         = 7;
localparam        CSH_APB_FWCPL_GO_LSB         = 0;
localparam        CSH_APB_FWCPL_GO_W           = 1;
localparam        CSH_APB_FWCPL_DROP_CTX_LSB   = 8;
localparam        CSH_APB_FWCPL_DROP_CTX_W     = 8;

// ----------------------------------------------------------------------------
// Firmware DMA request and return
// ----------------------------------------------------------------------------
localparam [11:0] CSH_APB_FWDMA_CTX            = 12'h340;
localparam [11:0] CSH_APB_FWDMA_TOTAL          = 12'h344;
localparam [11:0] CSH_APB_FWDMA_CHUNK          = 12'h348;
localparam [11:0] CSH_APB_FWDMA_BYTES          = 12'h34C;
localparam [11:0] CSH_APB_FWDMA_BUFADDR        = 12'h350;
localparam [11:0] CSH_APB_FWDMA_DIR            = 12'h354;
localparam [11:0] CSH_APB_FWDMA_CTRL           = 12'h358;
localparam [11:0] CSH_APB_FWDMA_RET_COUNT      = 12'h360;
localparam [11:0] CSH_APB_FWDMA_RET            = 12'h364;
localparam [11:0] CSH_APB_FWDMA_RET_POP        = 12'h368;
localparam        CSH_APB_FWDMA_DEPTH          = 16;

localparam        CSH_APB_FWDMA_CTX_LSB        = 0;
localparam        CSH_APB_FWDMA_CTX_W          = 8;
localparam        CSH_APB_FWDMA_TOTAL_LSB      = 0;
localparam        CSH_APB_FWDMA_TOTAL_W        = 19;
localparam        CSH_APB_FWDMA_CHUNK_LSB      = 0;
localparam        CSH_APB_FWDMA_CHUNK_W        = 6;
localparam        CSH_APB_FWDMA_BYTES_LSB      = 0;
localparam        CSH_APB_FWDMA_BYTES_W        = 13;
localparam [31:0] CSH_APB_FWDMA_BUFADDR_WMASK  = 32'hFFFF_F000;
localparam        CSH_APB_FWDMA_DIR_LSB        = 0;
localparam        CSH_APB_FWDMA_DIR_W          = 1;
localparam        CSH_APB_FWDMA_GO_LSB         = 0;
localparam        CSH_APB_FWDMA_GO_W           = 1;
localparam        CSH_APB_FWDMA_RET_COUNT_LSB  = 0;
localparam        CSH_APB_FWDMA_RET_COUNT_W    = 5;
localparam        CSH_APB_FWDMA_RET_CTX_LSB    = 0;
localparam        CSH_APB_FWDMA_RET_CTX_W      = 8;
localparam        CSH_APB_FWDMA_RET_CHUNK_LSB  = 8;
localparam        CSH_APB_FWDMA_RET_CHUNK_W    = 6;
localparam        CSH_APB_FWDMA_RET_STATUS_LSB = 16;
localparam        CSH_APB_FWDMA_RET_STATUS_W   = 15;
localparam        CSH_APB_FWDMA_RET_POP_LSB    = 0;
localparam        CSH_APB_FWDMA_RET_POP_W      = 1;

localparam [0:0]  CSH_APB_DMA_DIR_TO_HOST      = 1'b0;
localparam [0:0]  CSH_APB_DMA_DIR_FROM_HOST    = 1'b1;

// ----------------------------------------------------------------------------
// Abort slots
// ----------------------------------------------------------------------------
localparam [11:0] CSH_APB_ABT_BASE             = 12'h400;
localparam        CSH_APB_ABT_STRIDE           = 16;
localparam        CSH_APB_ABT_ID               = 0;
localparam        CSH_APB_ABT_SEQ              = 4;
localparam        CSH_APB_ABT_CTRL             = 8;
localparam        CSH_APB_ABT_STATE            = 12;

localparam        CSH_APB_ABT_CID_LSB          = 0;
localparam        CSH_APB_ABT_CID_W            = 16;
localparam        CSH_APB_ABT_SQID_LSB         = 16;
localparam        CSH_APB_ABT_SQID_W           = 6;
localparam        CSH_APB_ABT_SEQ_LSB          = 0;
localparam        CSH_APB_ABT_SEQ_W            = 16;
localparam        CSH_APB_ABT_ARM_LSB          = 0;
localparam        CSH_APB_ABT_ARM_W            = 1;
localparam        CSH_APB_ABT_DISARM_LSB       = 1;
localparam        CSH_APB_ABT_DISARM_W         = 1;
localparam        CSH_APB_ABT_STATE_LSB        = 0;
localparam        CSH_APB_ABT_STATE_W          = 3;

localparam [2:0]  CSH_APB_ABT_IDLE             = 3'd0;
localparam [2:0]  CSH_APB_ABT_ARMED            = 3'd1;
localparam [2:0]  CSH_APB_ABT_ABORTED          = 3'd2;
localparam [2:0]  CSH_APB_ABT_COMPLETED        = 3'd3;
localparam [2:0]  CSH_APB_ABT_EXPIRED          = 3'd4;

// An armed slot expires once this many entries were numbered after its own.
localparam        CSH_APB_ABT_EXPIRY           = 16384;
