// ============================================================================
// csh_dma_rd_defs.vh
// Read mover sizes, tag row layout and codes
// ============================================================================

// ----------------------------------------------------------------------------
// AXI encodings
// ----------------------------------------------------------------------------
localparam [2:0] CSH_DMA_RD_AXSIZE_BEAT = 3'd5;
localparam [1:0] CSH_DMA_RD_AXBURST_INCR = 2'b01;
localparam CSH_DMA_RD_RESP_ERR_BIT = 1;

// ----------------------------------------------------------------------------
// Beat geometry
// ----------------------------------------------------------------------------
localparam CSH_DMA_RD_DWORDS = 8;
localparam CSH_DMA_RD_DW_IDX_W = 3;
localparam CSH_DMA_RD_BYTE_IDX_W = 5;
localparam CSH_DMA_RD_RES_DWORDS = 7;
localparam CSH_DMA_RD_RES_W = 224;
localparam CSH_DMA_RD_BEAT_AW = 27;
localparam CSH_DMA_RD_CHUNK_BEAT_W = 7;
localparam CSH_DMA_RD_PAGE_HI_W = 20;
localparam CSH_DMA_RD_SPLIT_OFS_W = 9;
localparam CSH_DMA_RD_REQ_LEN_W = 10;
localparam CSH_DMA_RD_NBM1_W = 5;
localparam CSH_DMA_RD_ARLEN_W = 4;
localparam [CSH_DMA_RD_CHUNK_BEAT_W-1:0] CSH_DMA_RD_CHUNK_LAST_BEAT = 7'h7f;

// ----------------------------------------------------------------------------
// Chunk tracker
// ----------------------------------------------------------------------------
localparam CSH_DMA_RD_CHUNKS = 8;
localparam CSH_DMA_RD_ENTRY_W = 3;
localparam CSH_DMA_RD_READS_W = 5;
localparam CSH_DMA_RD_BEATS_W = 8;

// ----------------------------------------------------------------------------
// Tags and destinations
// ----------------------------------------------------------------------------
localparam CSH_DMA_RD_TAG_W = 5;
localparam CSH_DMA_RD_TAG_CNT_W = 6;
localparam CSH_DMA_RD_DEST_W = 2;
localparam [1:0] CSH_DMA_RD_DEST_FETCH = 2'd0;
localparam [1:0] CSH_DMA_RD_DEST_PRP = 2'd1;
localparam [1:0] CSH_DMA_RD_DEST_DATA = 2'd2;

// ----------------------------------------------------------------------------
// Tag row (one per tag in the tag RAM)
// ----------------------------------------------------------------------------
localparam CSH_DMA_RD_ROW_REF_LSB = 0;
localparam CSH_DMA_RD_ROW_REF_W = 10;
localparam CSH_DMA_RD_ROW_NBM1_LSB = 10;
localparam CSH_DMA_RD_ROW_BFIRST_LSB = 15;
localparam CSH_DMA_RD_ROW_BLAST_LSB = 18;
localparam CSH_DMA_RD_ROW_NEG_BIT = 23;
localparam CSH_DMA_RD_ROW_FLUSH_BIT = 24;
localparam CSH_DMA_RD_ROW_HADDR_LSB = 25;
localparam CSH_DMA_RD_ROW_HADDR_W = 62;
localparam CSH_DMA_RD_ROW_W = 87;

// ----------------------------------------------------------------------------
// Data read request (splitter to tag allocator)
// ----------------------------------------------------------------------------
localparam CSH_DMA_RD_REQ_W = 64 + 4 + 3 + 7 + 5 + 3 + 5 + 3 + 1 + 1 + 1;
localparam CSH_DMA_RD_REQ_ENTRY_LSB = 7 + 5 + 3 + 5 + 3 + 1 + 1 + 1;
localparam CSH_DMA_RD_REQ_LAST_BIT = 0;

// ----------------------------------------------------------------------------
// Buffer write path and error events
// ----------------------------------------------------------------------------
localparam CSH_DMA_RD_WFIFO_DEPTH = 4;
localparam CSH_DMA_RD_AWFIFO_DEPTH = 4;
localparam CSH_DMA_RD_BORD_DEPTH = 16;
localparam CSH_DMA_RD_ERR_DEPTH = 4;
localparam CSH_DMA_RD_REQ_DEPTH = 2;
localparam CSH_DMA_RD_CREDIT = 2;
localparam CSH_DMA_RD_RUN_MAX = 16;
localparam CSH_DMA_RD_RUN_W = 4;
localparam CSH_DMA_RD_FLUSH_WAIT = 4;
localparam CSH_DMA_RD_FLUSH_WAIT_W = 3;
