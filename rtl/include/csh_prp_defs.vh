// ============================================================================
// csh_prp_defs.vh
// PRP walker tables, row layouts and states
// ============================================================================

// ----------------------------------------------------------------------------
// Pending chunk table
// ----------------------------------------------------------------------------
localparam CSH_PRP_PEND_NUM       = 4;
localparam CSH_PRP_PEND_W         = 2;

localparam CSH_PRP_PST_W          = 3;
localparam CSH_PRP_PST_FREE       = 3'd0;
localparam CSH_PRP_PST_LOOK       = 3'd1;
localparam CSH_PRP_PST_BUSY       = 3'd2;
localparam CSH_PRP_PST_WAIT       = 3'd3;
localparam CSH_PRP_PST_FILL       = 3'd4;

// ----------------------------------------------------------------------------
// Lookup pipeline stages, bit positions in the stage vectors
// ----------------------------------------------------------------------------
localparam CSH_PRP_STAGES         = 5;
localparam CSH_PRP_STAGE_S1       = 0;
localparam CSH_PRP_STAGE_S2       = 1;
localparam CSH_PRP_STAGE_S3       = 2;
localparam CSH_PRP_STAGE_S4       = 3;
localparam CSH_PRP_STAGE_S5       = 4;

// ----------------------------------------------------------------------------
// List geometry
// ----------------------------------------------------------------------------
localparam CSH_PRP_PAGE_W         = 52;
localparam CSH_PRP_POS_W          = 9;
localparam CSH_PRP_POSX_W         = 10;
localparam CSH_PRP_LINE_W         = 7;
localparam CSH_PRP_LANES          = 4;
localparam CSH_PRP_LANE_W         = 2;
localparam CSH_PRP_QWORD_W        = 64;
localparam CSH_PRP_QWORD_SHIFT    = 3;
localparam CSH_PRP_NPAGES_W       = 8;
localparam CSH_PRP_SUM_W          = 20;

localparam [6:0]  CSH_PRP_LAST_LINE  = 7'd127;
localparam [1:0]  CSH_PRP_CHAIN_LANE = 2'd3;
localparam [9:0]  CSH_PRP_CHAIN_POS  = 10'd511;
localparam [9:0]  CSH_PRP_CHAIN_SUM  = 10'd513;
localparam [12:0] CSH_PRP_PAGE_BYTES = 13'd4096;
localparam [11:0] CSH_PRP_PAGE_MASK  = 12'hFFF;
localparam [7:0]  CSH_PRP_TWO_PAGES  = 8'd2;
localparam [4:0]  CSH_PRP_ONE_BEAT   = 5'd1;
localparam [4:0]  CSH_PRP_TWO_BEATS  = 5'd2;

// ----------------------------------------------------------------------------
// Fill tag, {list page, line}
// ----------------------------------------------------------------------------
localparam CSH_PRP_TAG_W          = 8;
localparam CSH_PRP_TAG_LIST_BIT   = 7;

// ----------------------------------------------------------------------------
// Stored list entry, {offset bad, page}
// ----------------------------------------------------------------------------
localparam CSH_PRP_ENT_W          = 53;
localparam CSH_PRP_ENT_BAD_BIT    = 52;

// ----------------------------------------------------------------------------
// Pointer row
// ----------------------------------------------------------------------------
localparam CSH_PRP_PTR_W          = 128;
localparam CSH_PRP_PTR_PRP1_LSB   = 0;
localparam CSH_PRP_PTR_PRP2_LSB   = 64;

// ----------------------------------------------------------------------------
// Next list page row
// ----------------------------------------------------------------------------
localparam CSH_PRP_NEXT_W         = 55;
localparam CSH_PRP_NEXT_BAD_BIT   = 52;
localparam CSH_PRP_NEXT_VALID_BIT = 53;
localparam CSH_PRP_NEXT_ERR_BIT   = 54;

// ----------------------------------------------------------------------------
// Window bank row, one 32-byte line of a list page
// ----------------------------------------------------------------------------
localparam CSH_PRP_BANK_W         = 222;
localparam CSH_PRP_BANK_TAG_LSB   = 212;
localparam CSH_PRP_BANK_VALID_BIT = 220;
localparam CSH_PRP_BANK_ERR_BIT   = 221;
