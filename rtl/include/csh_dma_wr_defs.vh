// ============================================================================
// csh_dma_wr_defs.vh
// Write mover sizes, queue depths and codes
// ============================================================================

// ----------------------------------------------------------------------------
// AXI encodings
// ----------------------------------------------------------------------------
localparam [2:0] CSH_DMA_WR_AXSIZE_BEAT  = 3'd5;
localparam [1:0] CSH_DMA_WR_AXBURST_INCR = 2'b01;
localparam       CSH_DMA_WR_RESP_ERR_BIT = 1;

// ----------------------------------------------------------------------------
// Beat and burst geometry
// ----------------------------------------------------------------------------
localparam CSH_DMA_WR_LANE_W       = 5;
localparam CSH_DMA_WR_SHIFT_W      = 3;
localparam CSH_DMA_WR_BEAT_AW      = 27;
localparam CSH_DMA_WR_SEG_BEATS_W  = 8;
localparam CSH_DMA_WR_LEN_W        = 4;
localparam CSH_DMA_WR_HOST_BLOCK_W = 9;
localparam CSH_DMA_WR_BUF_BLOCK_W  = 4;
localparam CSH_DMA_WR_HOST_PAGE_W  = 12;
localparam CSH_DMA_WR_HOST_START_W = 7;
localparam CSH_DMA_WR_OFS_W        = 12;

// ----------------------------------------------------------------------------
// Chunk table
// ----------------------------------------------------------------------------
localparam CSH_DMA_WR_CHUNKS  = 8;
localparam CSH_DMA_WR_ENTRY_W = 3;

// ----------------------------------------------------------------------------
// Queue depths
// ----------------------------------------------------------------------------
localparam CSH_DMA_WR_SEG_DEPTH      = 2;
localparam CSH_DMA_WR_RESP_DEPTH     = 8;
localparam CSH_DMA_WR_ORDER_DEPTH    = 8;
localparam CSH_DMA_WR_MISC_DEPTH     = 2;
localparam CSH_DMA_WR_RD_TRACK_DEPTH = 4;
localparam CSH_DMA_WR_ERR_DEPTH      = 2;
localparam CSH_DMA_WR_KEEP_DEPTH     = 16;
localparam CSH_DMA_WR_OUT_W          = 4;

// ----------------------------------------------------------------------------
// Host write kinds (write response attribution)
// ----------------------------------------------------------------------------
localparam       CSH_DMA_WR_KIND_W    = 2;
localparam [1:0] CSH_DMA_WR_KIND_DATA = 2'd0;
localparam [1:0] CSH_DMA_WR_KIND_CQE  = 2'd1;
localparam [1:0] CSH_DMA_WR_KIND_MSIX = 2'd2;

// ----------------------------------------------------------------------------
// Shared queue entries and head states
// ----------------------------------------------------------------------------
localparam CSH_DMA_WR_MISC_CQE   = 1'b0;
localparam CSH_DMA_WR_MISC_TOKEN = 1'b1;

localparam       CSH_DMA_WR_HEAD_W       = 2;
localparam [1:0] CSH_DMA_WR_HEAD_CHECK   = 2'd0;
localparam [1:0] CSH_DMA_WR_HEAD_LOOKUP  = 2'd1;
localparam [1:0] CSH_DMA_WR_HEAD_MESSAGE = 2'd2;
localparam [1:0] CSH_DMA_WR_HEAD_SENT    = 2'd3;

// ----------------------------------------------------------------------------
// Write order queue
// ----------------------------------------------------------------------------
localparam CSH_DMA_WR_ORDER_DATA = 1'b0;
localparam CSH_DMA_WR_ORDER_MISC = 1'b1;
