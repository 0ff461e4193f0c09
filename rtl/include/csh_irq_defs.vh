// ============================================================================
// csh_irq_defs.vh
// Interrupt unit sizes and codes
// ============================================================================

// ----------------------------------------------------------------------------
// MSI-X table storage
// ----------------------------------------------------------------------------
localparam CSH_IRQ_VEC_W          = 6;
localparam CSH_IRQ_TABLE_W        = 96;
localparam CSH_IRQ_TABLE_LO_LSB   = 0;
localparam CSH_IRQ_TABLE_HI_LSB   = 32;
localparam CSH_IRQ_TABLE_DATA_LSB = 64;
localparam CSH_IRQ_DWSEL_W        = 2;
localparam CSH_IRQ_DWSEL_LO       = 2'd0;
localparam CSH_IRQ_DWSEL_HI       = 2'd1;
localparam CSH_IRQ_DWSEL_DATA     = 2'd2;
localparam CSH_IRQ_DWSEL_VCTRL    = 2'd3;

// ----------------------------------------------------------------------------
// Window decode, offsets from the MSI-X table base
// ----------------------------------------------------------------------------
localparam CSH_IRQ_PBA_BIT        = 12;
localparam CSH_IRQ_ENTRY_LSB      = 4;
localparam CSH_IRQ_ENTRY_W        = 8;
localparam CSH_IRQ_DWORD_LSB      = 2;
localparam CSH_IRQ_PBA_IDX_LSB    = 2;
localparam CSH_IRQ_PBA_IDX_W      = 10;
localparam CSH_IRQ_PBA_W          = 64;

// ----------------------------------------------------------------------------
// Aggregation
// ----------------------------------------------------------------------------
localparam CSH_IRQ_TOKEN_DEPTH    = 4;
localparam CSH_IRQ_TOKEN_CNT_W    = 3;
localparam CSH_IRQ_PEND_DEPTH     = 4;
localparam CSH_IRQ_KIND_NOTIFY    = 1'b0;
localparam CSH_IRQ_KIND_DUE       = 1'b1;

// ----------------------------------------------------------------------------
// Aggregation rows
// ----------------------------------------------------------------------------
// Deadlines are compared modulo 2^CSH_IRQ_DEADLINE_W, so the width must hold
// the largest TIME plus the ticks of one sweep period with a bit to spare.
localparam CSH_IRQ_DEADLINE_W     = 10;

// Entries and their answers are counted modulo 2^CSH_IRQ_SEQ_W, so the width
// must hold the notifications that can wait between the host write queue and
// the row answer (the csh_cpl notification FIFO plus the request stages).
localparam CSH_IRQ_SEQ_W          = 5;
