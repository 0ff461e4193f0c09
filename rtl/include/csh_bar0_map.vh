// ============================================================================
// csh_bar0_map.vh
// BAR0 register offsets, fields and reset values
// ============================================================================

// ----------------------------------------------------------------------------
// Controller register offsets
// ----------------------------------------------------------------------------
localparam [13:0] CSH_BAR0_CAP                = 14'h0000;
localparam [13:0] CSH_BAR0_CAP_HI             = 14'h0004;
localparam [13:0] CSH_BAR0_VS                 = 14'h0008;
localparam [13:0] CSH_BAR0_INTMS              = 14'h000C;
localparam [13:0] CSH_BAR0_INTMC              = 14'h0010;
localparam [13:0] CSH_BAR0_CC                 = 14'h0014;
localparam [13:0] CSH_BAR0_CSTS               = 14'h001C;
localparam [13:0] CSH_BAR0_NSSR               = 14'h0020;
localparam [13:0] CSH_BAR0_AQA                = 14'h0024;
localparam [13:0] CSH_BAR0_ASQ                = 14'h0028;
localparam [13:0] CSH_BAR0_ASQ_HI             = 14'h002C;
localparam [13:0] CSH_BAR0_ACQ                = 14'h0030;
localparam [13:0] CSH_BAR0_ACQ_HI             = 14'h0034;

// ----------------------------------------------------------------------------
// CAP fields, bit positions in the 64-bit register
// ----------------------------------------------------------------------------
localparam        CSH_BAR0_CAP_MQES_LSB       = 0;
localparam        CSH_BAR0_CAP_MQES_W         = 16;
localparam        CSH_BAR0_CAP_CQR_LSB        = 16;
localparam        CSH_BAR0_CAP_CQR_W          = 1;
localparam        CSH_BAR0_CAP_AMS_LSB        = 17;
localparam        CSH_BAR0_CAP_AMS_W          = 2;
localparam        CSH_BAR0_CAP_TO_LSB         = 24;
localparam        CSH_BAR0_CAP_TO_W           = 8;
localparam        CSH_BAR0_CAP_DSTRD_LSB      = 32;
localparam        CSH_BAR0_CAP_DSTRD_W        = 4;
localparam        CSH_BAR0_CAP_NSSRS_LSB      = 36;
localparam        CSH_BAR0_CAP_NSSRS_W        = 1;
localparam        CSH_BAR0_CAP_CSS_LSB        = 37;
localparam        CSH_BAR0_CAP_CSS_W          = 8;
localparam        CSH_BAR0_CAP_BPS_LSB        = 45;
localparam        CSH_BAR0_CAP_BPS_W          = 1;
localparam        CSH_BAR0_CAP_MPSMIN_LSB     = 48;
localparam        CSH_BAR0_CAP_MPSMIN_W       = 4;
localparam        CSH_BAR0_CAP_MPSMAX_LSB     = 52;
localparam        CSH_BAR0_CAP_MPSMAX_W       = 4;

// ----------------------------------------------------------------------------
// CAP values
// ----------------------------------------------------------------------------
// TO is in units of 500 ms, so 14h gives the host 10 s for every RDY change.
localparam [15:0] CSH_BAR0_CAP_MQES_VAL       = 16'h0FFF;
localparam [1:0]  CSH_BAR0_CAP_AMS_VAL        = 2'b01;
localparam [7:0]  CSH_BAR0_CAP_TO_VAL         = 8'h14;
localparam [7:0]  CSH_BAR0_CAP_CSS_VAL        = 8'h01;
localparam [63:0] CSH_BAR0_CAP_RESET          = 64'h0000_0020_1403_0FFF;
localparam [31:0] CSH_BAR0_VS_RESET           = 32'h0001_0400;

// ----------------------------------------------------------------------------
// CC fields
// ----------------------------------------------------------------------------
localparam        CSH_BAR0_CC_EN_LSB          = 0;
localparam        CSH_BAR0_CC_EN_W            = 1;
localparam        CSH_BAR0_CC_CSS_LSB         = 4;
localparam        CSH_BAR0_CC_CSS_W           = 3;
localparam        CSH_BAR0_CC_MPS_LSB         = 7;
localparam        CSH_BAR0_CC_MPS_W           = 4;
localparam        CSH_BAR0_CC_AMS_LSB         = 11;
localparam        CSH_BAR0_CC_AMS_W           = 3;
localparam        CSH_BAR0_CC_SHN_LSB         = 14;
localparam        CSH_BAR0_CC_SHN_W           = 2;
localparam        CSH_BAR0_CC_IOSQES_LSB      = 16;
localparam        CSH_BAR0_CC_IOSQES_W        = 4;
localparam        CSH_BAR0_CC_IOCQES_LSB      = 20;
localparam        CSH_BAR0_CC_IOCQES_W        = 4;
localparam [31:0] CSH_BAR0_CC_RESET           = 32'h0000_0000;
localparam [31:0] CSH_BAR0_CC_WMASK           = 32'h00FF_FFF1;

// ----------------------------------------------------------------------------
// CC codes
// ----------------------------------------------------------------------------
localparam [2:0]  CSH_BAR0_CC_CSS_NVM         = 3'b000;
localparam [3:0]  CSH_BAR0_CC_MPS_4K          = 4'd0;
localparam [2:0]  CSH_BAR0_CC_AMS_RR          = 3'b000;
localparam [2:0]  CSH_BAR0_CC_AMS_WRR         = 3'b001;
localparam [1:0]  CSH_BAR0_CC_SHN_NONE        = 2'b00;
localparam [1:0]  CSH_BAR0_CC_SHN_NORMAL      = 2'b01;
localparam [1:0]  CSH_BAR0_CC_SHN_ABRUPT      = 2'b10;
localparam [3:0]  CSH_BAR0_CC_IOSQES_VAL      = 4'd6;
localparam [3:0]  CSH_BAR0_CC_IOCQES_VAL      = 4'd4;

// ----------------------------------------------------------------------------
// CSTS fields
// ----------------------------------------------------------------------------
localparam        CSH_BAR0_CSTS_RDY_LSB       = 0;
localparam        CSH_BAR0_CSTS_RDY_W         = 1;
localparam        CSH_BAR0_CSTS_CFS_LSB       = 1;
localparam        CSH_BAR0_CSTS_CFS_W         = 1;
localparam        CSH_BAR0_CSTS_SHST_LSB      = 2;
localparam        CSH_BAR0_CSTS_SHST_W        = 2;
localparam        CSH_BAR0_CSTS_NSSRO_LSB     = 4;
localparam        CSH_BAR0_CSTS_NSSRO_W       = 1;
localparam        CSH_BAR0_CSTS_PP_LSB        = 5;
localparam        CSH_BAR0_CSTS_PP_W          = 1;
localparam [31:0] CSH_BAR0_CSTS_RESET         = 32'h0000_0000;
localparam [1:0]  CSH_BAR0_SHST_NORMAL        = 2'b00;
localparam [1:0]  CSH_BAR0_SHST_OCCURRING     = 2'b01;
localparam [1:0]  CSH_BAR0_SHST_COMPLETE      = 2'b10;

// ----------------------------------------------------------------------------
// AQA, ASQ and ACQ fields
// ----------------------------------------------------------------------------
localparam        CSH_BAR0_AQA_ASQS_LSB       = 0;
localparam        CSH_BAR0_AQA_ASQS_W         = 12;
localparam        CSH_BAR0_AQA_ACQS_LSB       = 16;
localparam        CSH_BAR0_AQA_ACQS_W         = 12;
localparam [31:0] CSH_BAR0_AQA_WMASK          = 32'h0FFF_0FFF;
localparam        CSH_BAR0_AQ_BASE_LSB        = 12;
localparam        CSH_BAR0_AQ_BASE_W          = 52;
localparam [31:0] CSH_BAR0_AQ_BASE_WMASK      = 32'hFFFF_F000;

// ----------------------------------------------------------------------------
// Doorbells
// ----------------------------------------------------------------------------
localparam [13:0] CSH_BAR0_DB_BASE            = 14'h1000;
localparam [13:0] CSH_BAR0_DB_LIMIT           = 14'h1FFF;
localparam        CSH_BAR0_DB_STRIDE          = 8;
localparam        CSH_BAR0_DB_SQ_OFS          = 0;
localparam        CSH_BAR0_DB_CQ_OFS          = 4;
localparam        CSH_BAR0_DB_IDX_LSB         = 3;
localparam        CSH_BAR0_DB_IDX_W           = 9;
localparam        CSH_BAR0_DB_CQ_BIT          = 2;

// ----------------------------------------------------------------------------
// MSI-X table and PBA
// ----------------------------------------------------------------------------
localparam [13:0] CSH_BAR0_MSIX_TABLE         = 14'h2000;
localparam [13:0] CSH_BAR0_MSIX_LIMIT         = 14'h2FFF;
localparam        CSH_BAR0_MSIX_ENTRY_BYTES   = 16;
localparam        CSH_BAR0_MSIX_IDX_LSB       = 4;
localparam        CSH_BAR0_MSIX_IDX_W         = 8;
localparam        CSH_BAR0_MSIX_ADDR_LO       = 0;
localparam        CSH_BAR0_MSIX_ADDR_HI       = 4;
localparam        CSH_BAR0_MSIX_DATA          = 8;
localparam        CSH_BAR0_MSIX_VCTRL         = 12;
localparam        CSH_BAR0_MSIX_MASK_LSB      = 0;
localparam        CSH_BAR0_MSIX_MASK_W        = 1;
localparam [31:0] CSH_BAR0_MSIX_VCTRL_RESET   = 32'h0000_0001;
localparam [31:0] CSH_BAR0_MSIX_ADDR_LO_WMASK = 32'hFFFF_FFFC;
localparam [13:0] CSH_BAR0_MSIX_PBA           = 14'h3000;
localparam [13:0] CSH_BAR0_MSIX_PBA_LIMIT     = 14'h3FFF;
localparam        CSH_BAR0_MSIX_PBA_DWORDS    = 2;
