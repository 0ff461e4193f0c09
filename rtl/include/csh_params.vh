// ============================================================================
// csh_params.vh
// Block sizes and common field widths
// ============================================================================

// ----------------------------------------------------------------------------
// Queues and contexts
// ----------------------------------------------------------------------------
localparam CSH_NUM_QUEUES      = 33;
localparam CSH_QID_W           = 6;
localparam CSH_QPTR_W          = 12;
localparam CSH_NUM_CTX         = 256;
localparam CSH_CTX_W           = 8;
localparam CSH_AER_LIMIT       = 4;
localparam CSH_ADMIN_RESERVE   = 8;
localparam CSH_SEQ_W           = 16;
localparam CSH_SQE_SLOTS       = 32;
localparam CSH_SQE_SLOT_W      = 5;
localparam CSH_FETCH_MAX       = 8;
localparam CSH_ABORT_SLOTS     = 4;
localparam CSH_ABORT_SLOT_W    = 2;

// ----------------------------------------------------------------------------
// Namespaces and transfers
// ----------------------------------------------------------------------------
localparam CSH_NUM_NS          = 4;
localparam CSH_NSIDX_W         = 2;
localparam CSH_LBA_W           = 64;
localparam CSH_NLB_W           = 16;
localparam CSH_CHUNK_BYTES     = 4096;
localparam CSH_CHUNK_SHIFT     = 12;
localparam CSH_MAX_CHUNKS      = 64;
localparam CSH_CHUNK_W         = 6;
localparam CSH_SLOTCNT_W       = 7;
localparam CSH_XFER_W          = 19;
localparam CSH_CHUNK_LEN_W     = 13;
localparam CSH_PAGE_OFS_W      = 12;
localparam CSH_MDTS_BYTES      = 262144;

// ----------------------------------------------------------------------------
// Host and buffer ports
// ----------------------------------------------------------------------------
localparam CSH_HADDR_W         = 64;
localparam CSH_HDATA_W         = 256;
localparam CSH_HSTRB_W         = 32;
localparam CSH_HID_W           = 5;
localparam CSH_NUM_TAGS        = 32;
localparam CSH_DATA_TAGS       = 28;
localparam CSH_BEAT_BYTES      = 32;
localparam CSH_BEAT_SHIFT      = 5;
localparam CSH_MAX_BURST_BYTES = 512;
localparam CSH_MAX_BURST_BEATS = 16;
localparam CSH_BUF_AW          = 32;
localparam CSH_HOST_WRITE_ID   = 5'd0;

// ----------------------------------------------------------------------------
// Register ports
// ----------------------------------------------------------------------------
localparam CSH_BAR0_AW         = 14;
localparam CSH_APB_AW          = 12;
localparam CSH_REG_W           = 32;

// ----------------------------------------------------------------------------
// Entries
// ----------------------------------------------------------------------------
localparam CSH_SQE_W           = 512;
localparam CSH_SQE_BYTES       = 64;
localparam CSH_CQE_W           = 128;
localparam CSH_CQE_BYTES       = 16;
localparam CSH_STATUS_W        = 15;
localparam CSH_MSIX_VECTORS    = 33;
localparam CSH_IV_W            = 6;

// ----------------------------------------------------------------------------
// Field widths
// ----------------------------------------------------------------------------
localparam CSH_CID_W           = 16;
localparam CSH_NSID_W          = 32;
localparam CSH_DW_W            = 32;
localparam CSH_OPC_W           = 8;
localparam CSH_PRIO_W          = 2;
localparam CSH_AB_W            = 3;
localparam CSH_WEIGHT_W        = 8;
localparam CSH_AGG_W           = 8;
localparam CSH_TICK_W          = 16;
localparam CSH_RESP_W          = 2;
localparam CSH_MSIX_AW         = 13;
localparam CSH_MSIX_CNT_W      = 8;
localparam CSH_AXLEN_W         = 8;
localparam CSH_AXSIZE_W        = 3;
localparam CSH_AXBURST_W       = 2;
