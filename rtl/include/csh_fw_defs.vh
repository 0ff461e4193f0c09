// ============================================================================
// csh_fw_defs.vh
// Firmware unit states and private sizes
// ============================================================================

// ----------------------------------------------------------------------------
// Mailbox RAM
// ----------------------------------------------------------------------------
// Each entry takes four rows of the macro: SQE dwords 0-7, dwords 8-15 and a
// tag row laid out as MBOX_INFO. The fourth row is unused.
localparam        CSH_FW_MBOX_DEPTH     = 16;
localparam        CSH_FW_MBOX_PTR_W     = 4;
localparam        CSH_FW_MBOX_CNT_W     = 5;
localparam        CSH_FW_MBOX_ROWS      = 64;
localparam        CSH_FW_MBOX_ROW_AW    = 6;
localparam        CSH_FW_MBOX_ROW_W     = 256;
localparam        CSH_FW_MBOX_SUB_W     = 2;
localparam [1:0]  CSH_FW_MBOX_SUB_LO    = 2'd0;
localparam [1:0]  CSH_FW_MBOX_SUB_HI    = 2'd1;
localparam [1:0]  CSH_FW_MBOX_SUB_TAG   = 2'd2;

// ----------------------------------------------------------------------------
// Mailbox write and read sequencers
// ----------------------------------------------------------------------------
localparam        CSH_FW_MBWR_W         = 2;
localparam [1:0]  CSH_FW_MBWR_IDLE      = 2'd0;
localparam [1:0]  CSH_FW_MBWR_HI        = 2'd1;
localparam [1:0]  CSH_FW_MBWR_TAG       = 2'd2;

localparam        CSH_FW_RD_W           = 2;
localparam [1:0]  CSH_FW_RD_IDLE        = 2'd0;
localparam [1:0]  CSH_FW_RD_DATA        = 2'd1;
localparam [1:0]  CSH_FW_RD_DONE        = 2'd2;

// ----------------------------------------------------------------------------
// Firmware DMA return FIFO
// ----------------------------------------------------------------------------
localparam        CSH_FW_RET_DEPTH      = 16;
localparam        CSH_FW_RET_PTR_W      = 4;
localparam        CSH_FW_RET_CNT_W      = 5;
localparam        CSH_FW_RET_W          = 29;

// ----------------------------------------------------------------------------
// Queue primitive sequencer
// ----------------------------------------------------------------------------
localparam        CSH_FW_QOP_ST_W       = 2;
localparam [1:0]  CSH_FW_QOP_IDLE       = 2'd0;
localparam [1:0]  CSH_FW_QOP_REQ        = 2'd1;
localparam [1:0]  CSH_FW_QOP_WAIT       = 2'd2;
localparam [1:0]  CSH_FW_QOP_FLUSH      = 2'd3;

// ----------------------------------------------------------------------------
// Abort slots
// ----------------------------------------------------------------------------
// A slot that has left ARMED cannot be armed again for this many cycles, so a
// late report of its previous target is ignored rather than applied.
localparam        CSH_FW_ABT_QUIET      = 8;
localparam        CSH_FW_ABT_QUIET_W    = 4;
localparam        CSH_FW_ABT_ID_W       = 22;
// Numbers assigned after a window of aborts opens before its fence is requested
localparam        CSH_FW_ABT_FENCE_DIST = 8192;

// ----------------------------------------------------------------------------
// Event sources into the event block
// ----------------------------------------------------------------------------
localparam        CSH_FW_EVT_W          = 14;
