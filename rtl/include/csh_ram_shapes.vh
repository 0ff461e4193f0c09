// ============================================================================
// csh_ram_shapes.vh
// Shape codes for the RAM wrappers
// ============================================================================

// ----------------------------------------------------------------------------
// Flop array
// ----------------------------------------------------------------------------
localparam CSH_SHAPE_FLOP          = 0;

// ----------------------------------------------------------------------------
// Single-port macros (fakeram7, fakeram)
// ----------------------------------------------------------------------------
localparam CSH_SHAPE_RAM7_256X256  = 1;
localparam CSH_SHAPE_RAM7_64X256   = 2;
localparam CSH_SHAPE_RAM7_256X32   = 3;
localparam CSH_SHAPE_RAM7_256X34   = 4;
localparam CSH_SHAPE_RAM7_128X64   = 5;
localparam CSH_SHAPE_RAM7_2048X39  = 6;
localparam CSH_SHAPE_RAM7_64X21    = 7;
localparam CSH_SHAPE_RAM7_64X25    = 8;
localparam CSH_SHAPE_RAM7_64X28    = 9;
localparam CSH_SHAPE_RAM_256X128   = 10;
localparam CSH_SHAPE_RAM_256X64    = 11;
localparam CSH_SHAPE_RAM_512X8     = 12;
localparam CSH_SHAPE_RAM_32X46     = 13;
localparam CSH_SHAPE_RAM_64X20     = 14;
localparam CSH_SHAPE_RAM_64X22     = 15;

// ----------------------------------------------------------------------------
// One-read one-write macros (fakeregfile)
// ----------------------------------------------------------------------------
localparam CSH_SHAPE_RF_128X64     = 16;
localparam CSH_SHAPE_RF_64X64      = 17;
localparam CSH_SHAPE_RF_32X46      = 18;

// ----------------------------------------------------------------------------
// Flop array limit
// ----------------------------------------------------------------------------
localparam CSH_FLOP_RAM_MAX_BITS   = 4096;
