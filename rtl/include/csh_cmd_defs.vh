// ============================================================================
// csh_cmd_defs.vh
// Context row layout and tracker codes
// ============================================================================

// ----------------------------------------------------------------------------
// Owner states
// ----------------------------------------------------------------------------
localparam        CSH_CMD_OWN_W           = 2;
localparam [1:0]  CSH_CMD_OWN_FREE        = 2'd0;
localparam [1:0]  CSH_CMD_OWN_HW          = 2'd1;
localparam [1:0]  CSH_CMD_OWN_FW          = 2'd2;
localparam [1:0]  CSH_CMD_OWN_DONE        = 2'd3;

// ----------------------------------------------------------------------------
// Context row fields
// ----------------------------------------------------------------------------
localparam        CSH_CMD_ROW_OWN_LSB     = 0;
localparam        CSH_CMD_ROW_SQID_LSB    = 2;
localparam        CSH_CMD_ROW_CID_LSB     = 8;
localparam        CSH_CMD_ROW_SEQ_LSB     = 24;
localparam        CSH_CMD_ROW_OPC_LSB     = 40;
localparam        CSH_CMD_ROW_DIR_BIT     = 48;
localparam        CSH_CMD_ROW_LEN_LSB     = 49;
localparam        CSH_CMD_ROW_CHUNKS_LSB  = 68;
localparam        CSH_CMD_ROW_RCVD_LSB    = 75;
localparam        CSH_CMD_ROW_RET_LSB     = 82;
localparam        CSH_CMD_ROW_DONE_BIT    = 89;
localparam        CSH_CMD_ROW_DSLOTS_LSB  = 90;
localparam        CSH_CMD_ROW_DSTAT_LSB   = 97;
localparam        CSH_CMD_ROW_ERR_LSB     = 112;
localparam        CSH_CMD_ROW_ABORT_BIT   = 127;
localparam        CSH_CMD_ROW_DW0_LSB     = 128;
localparam        CSH_CMD_ROW_DW1_LSB     = 160;
localparam        CSH_CMD_ROW_SLOT_LSB    = 192;
localparam        CSH_CMD_ROW_USED_W      = CSH_CMD_ROW_SLOT_LSB + CSH_QPTR_W;

// ----------------------------------------------------------------------------
// Tracker operations, also the arbiter request index
// ----------------------------------------------------------------------------
localparam        CSH_CMD_NUM_OPS         = 6;
localparam        CSH_CMD_OP_W            = 3;
localparam [2:0]  CSH_CMD_OP_ALLOC        = 3'd0;
localparam [2:0]  CSH_CMD_OP_SLOT         = 3'd1;
localparam [2:0]  CSH_CMD_OP_RET          = 3'd2;
localparam [2:0]  CSH_CMD_OP_DONE         = 3'd3;
localparam [2:0]  CSH_CMD_OP_FWDMA        = 3'd4;
localparam [2:0]  CSH_CMD_OP_FWCPL        = 3'd5;

// ----------------------------------------------------------------------------
// Buffer depths
// ----------------------------------------------------------------------------
localparam        CSH_CMD_PREFETCH_DEPTH  = 4;
localparam        CSH_CMD_OUT_DEPTH       = 2;
localparam        CSH_CMD_RES_W           = 2;   // counts 0 to CSH_CMD_OUT_DEPTH

// ----------------------------------------------------------------------------
// Transfer limits in LBAs (NLB + 1)
// ----------------------------------------------------------------------------
localparam        CSH_CMD_LBA4K_SHIFT     = 12;
localparam        CSH_CMD_LBA512_SHIFT    = 9;
localparam        CSH_CMD_MAX_LBAS_4K     = CSH_MDTS_BYTES >> CSH_CMD_LBA4K_SHIFT;
localparam        CSH_CMD_MAX_LBAS_512    = CSH_MDTS_BYTES >> CSH_CMD_LBA512_SHIFT;
localparam        CSH_CMD_NLB1_W          = CSH_NLB_W + 1;
localparam        CSH_CMD_SPAN_W          = CSH_CMD_NLB1_W + CSH_PAGE_OFS_W;

// ----------------------------------------------------------------------------
// Status values not in the shared table
// ----------------------------------------------------------------------------
localparam [14:0] CSH_CMD_STS_SQ_DELETED  = 15'h0008;
