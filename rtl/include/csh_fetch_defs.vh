// ============================================================================
// csh_fetch_defs.vh
// Submission fetch private sizes and row fields
// ============================================================================

localparam CSH_FETCH_CNT_W        = 9;
localparam CSH_FETCH_N_W          = 4;
localparam CSH_FETCH_PICKQ_DEPTH  = 4;
localparam CSH_FETCH_HRDQ_DEPTH   = 6;
localparam CSH_FETCH_RING_PTR_W   = 6;
localparam CSH_FETCH_RING_ROWS    = 64;
localparam CSH_FETCH_ROW_ADDR_W   = 6;
localparam CSH_FETCH_PAGE_ENTRIES = 64;
localparam CSH_FETCH_ENTRY_SHIFT  = 6;
localparam CSH_FETCH_DIST_W       = 3;
localparam CSH_FETCH_PEND_W       = 4;
localparam CSH_FETCH_CREDIT_W     = 10;

// Burst limit of one fetch in the entry count width
localparam [CSH_FETCH_N_W-1:0] CSH_FETCH_N_MAX = CSH_FETCH_MAX;

// ----------------------------------------------------------------------------
// Pick row (fetch pointer, class, issued count)
// ----------------------------------------------------------------------------
localparam CSH_FETCH_ROW_PTR_LSB    = 0;
localparam CSH_FETCH_ROW_CLS_LSB    = 12;
localparam CSH_FETCH_ROW_ISSUED_LSB = 14;
localparam CSH_FETCH_ROW_W          = 23;

// ----------------------------------------------------------------------------
// WRR classes
// ----------------------------------------------------------------------------
localparam CSH_FETCH_CLS_W        = 2;
localparam CSH_FETCH_CLS_HIGH     = 2'd1;
localparam CSH_FETCH_CLS_MEDIUM   = 2'd2;
localparam CSH_FETCH_CLS_LOW      = 2'd3;

// ----------------------------------------------------------------------------
// Row read purposes
// ----------------------------------------------------------------------------
localparam CSH_FETCH_RD_PICK      = 1'b0;
localparam CSH_FETCH_RD_CREATE    = 1'b1;
