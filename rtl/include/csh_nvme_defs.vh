// ============================================================================
// csh_nvme_defs.vh
// NVMe opcodes, status codes and entry layouts
// ============================================================================

// ----------------------------------------------------------------------------
// Admin opcodes
// ----------------------------------------------------------------------------
localparam [7:0]  CSH_OPC_ADM_DELETE_SQ    = 8'h00;
localparam [7:0]  CSH_OPC_ADM_CREATE_SQ    = 8'h01;
localparam [7:0]  CSH_OPC_ADM_GET_LOG_PAGE = 8'h02;
localparam [7:0]  CSH_OPC_ADM_DELETE_CQ    = 8'h04;
localparam [7:0]  CSH_OPC_ADM_CREATE_CQ    = 8'h05;
localparam [7:0]  CSH_OPC_ADM_IDENTIFY     = 8'h06;
localparam [7:0]  CSH_OPC_ADM_ABORT        = 8'h08;
localparam [7:0]  CSH_OPC_ADM_SET_FEATURES = 8'h09;
localparam [7:0]  CSH_OPC_ADM_GET_FEATURES = 8'h0A;
localparam [7:0]  CSH_OPC_ADM_ASYNC_EVENT  = 8'h0C;
localparam [7:0]  CSH_OPC_ADM_FW_COMMIT    = 8'h10;
localparam [7:0]  CSH_OPC_ADM_FW_DOWNLOAD  = 8'h11;
localparam [7:0]  CSH_OPC_ADM_KEEP_ALIVE   = 8'h18;
localparam [7:0]  CSH_OPC_ADM_FORMAT_NVM   = 8'h80;

// ----------------------------------------------------------------------------
// NVM opcodes
// ----------------------------------------------------------------------------
localparam [7:0]  CSH_OPC_NVM_FLUSH        = 8'h00;
localparam [7:0]  CSH_OPC_NVM_WRITE        = 8'h01;
localparam [7:0]  CSH_OPC_NVM_READ         = 8'h02;
localparam [7:0]  CSH_OPC_NVM_WRITE_UNCOR  = 8'h04;
localparam [7:0]  CSH_OPC_NVM_COMPARE      = 8'h05;
localparam [7:0]  CSH_OPC_NVM_WRITE_ZEROES = 8'h08;
localparam [7:0]  CSH_OPC_NVM_DSM          = 8'h09;
localparam [7:0]  CSH_OPC_NVM_VERIFY       = 8'h0C;

// ----------------------------------------------------------------------------
// Status code types and codes
// ----------------------------------------------------------------------------
localparam [2:0]  CSH_SCT_GENERIC          = 3'h0;
localparam [2:0]  CSH_SCT_CMD_SPECIFIC     = 3'h1;
localparam [2:0]  CSH_SCT_MEDIA            = 3'h2;

localparam [7:0]  CSH_SC_SUCCESS           = 8'h00;
localparam [7:0]  CSH_SC_INVALID_OPCODE    = 8'h01;
localparam [7:0]  CSH_SC_INVALID_FIELD     = 8'h02;
localparam [7:0]  CSH_SC_DATA_XFER_ERROR   = 8'h04;
localparam [7:0]  CSH_SC_INTERNAL_ERROR    = 8'h06;
localparam [7:0]  CSH_SC_ABORT_REQUESTED   = 8'h07;
localparam [7:0]  CSH_SC_ABORT_SQ_DELETED  = 8'h08;
localparam [7:0]  CSH_SC_INVALID_NS        = 8'h0B;
localparam [7:0]  CSH_SC_PRP_OFFSET        = 8'h13;
localparam [7:0]  CSH_SC_LBA_RANGE         = 8'h80;
localparam [7:0]  CSH_SC_UNRECOVERED_READ  = 8'h81;

// ----------------------------------------------------------------------------
// Status field, CQE DW3 bits 31:17
// ----------------------------------------------------------------------------
localparam        CSH_STS_SC_LSB           = 0;
localparam        CSH_STS_SC_W             = 8;
localparam        CSH_STS_SCT_LSB          = 8;
localparam        CSH_STS_SCT_W            = 3;
localparam        CSH_STS_CRD_LSB          = 11;
localparam        CSH_STS_CRD_W            = 2;
localparam        CSH_STS_M_LSB            = 13;
localparam        CSH_STS_M_W              = 1;
localparam        CSH_STS_DNR_LSB          = 14;
localparam        CSH_STS_DNR_W            = 1;

// ----------------------------------------------------------------------------
// Status field values used by the block
// ----------------------------------------------------------------------------
localparam [14:0] CSH_STS_SUCCESS          = 15'h0000;
localparam [14:0] CSH_STS_INVALID_FIELD    = 15'h4002;
localparam [14:0] CSH_STS_DATA_XFER_ERROR  = 15'h0004;
localparam [14:0] CSH_STS_INTERNAL_ERROR   = 15'h0006;
localparam [14:0] CSH_STS_ABORT_REQUESTED  = 15'h0007;
localparam [14:0] CSH_STS_INVALID_NS       = 15'h400B;
localparam [14:0] CSH_STS_PRP_OFFSET       = 15'h4013;
localparam [14:0] CSH_STS_LBA_RANGE        = 15'h4080;
localparam [14:0] CSH_STS_UNRECOVERED_READ = 15'h0281;

// ----------------------------------------------------------------------------
// Submission entry fields, bit positions in the 512-bit entry
// ----------------------------------------------------------------------------
localparam        CSH_SQE_OPC_LSB          = 0;
localparam        CSH_SQE_OPC_W            = 8;
localparam        CSH_SQE_FUSE_LSB         = 8;
localparam        CSH_SQE_FUSE_W           = 2;
localparam        CSH_SQE_PSDT_LSB         = 14;
localparam        CSH_SQE_PSDT_W           = 2;
localparam        CSH_SQE_CID_LSB          = 16;
localparam        CSH_SQE_CID_W            = 16;
localparam        CSH_SQE_NSID_LSB         = 32;
localparam        CSH_SQE_NSID_W           = 32;
localparam        CSH_SQE_MPTR_LSB         = 128;
localparam        CSH_SQE_MPTR_W           = 64;
localparam        CSH_SQE_PRP1_LSB         = 192;
localparam        CSH_SQE_PRP1_W           = 64;
localparam        CSH_SQE_PRP2_LSB         = 256;
localparam        CSH_SQE_PRP2_W           = 64;
localparam        CSH_SQE_CDW10_LSB        = 320;
localparam        CSH_SQE_CDW11_LSB        = 352;
localparam        CSH_SQE_CDW12_LSB        = 384;
localparam        CSH_SQE_CDW13_LSB        = 416;
localparam        CSH_SQE_CDW14_LSB        = 448;
localparam        CSH_SQE_CDW15_LSB        = 480;
localparam        CSH_SQE_CDW_W            = 32;
localparam        CSH_SQE_SLBA_LSB         = 320;
localparam        CSH_SQE_SLBA_W           = 64;
localparam        CSH_SQE_NLB_LSB          = 384;
localparam        CSH_SQE_NLB_W            = 16;
localparam        CSH_SQE_FUA_LSB          = 414;
localparam        CSH_SQE_FUA_W            = 1;

localparam [31:0] CSH_NSID_ALL             = 32'hFFFF_FFFF;

// ----------------------------------------------------------------------------
// Completion entry fields, bit positions in the 128-bit entry
// ----------------------------------------------------------------------------
localparam        CSH_CQE_DW0_LSB          = 0;
localparam        CSH_CQE_DW0_W            = 32;
localparam        CSH_CQE_DW1_LSB          = 32;
localparam        CSH_CQE_DW1_W            = 32;
localparam        CSH_CQE_SQHD_LSB         = 64;
localparam        CSH_CQE_SQHD_W           = 16;
localparam        CSH_CQE_SQID_LSB         = 80;
localparam        CSH_CQE_SQID_W           = 16;
localparam        CSH_CQE_CID_LSB          = 96;
localparam        CSH_CQE_CID_W            = 16;
localparam        CSH_CQE_PHASE_LSB        = 112;
localparam        CSH_CQE_PHASE_W          = 1;
localparam        CSH_CQE_STATUS_LSB       = 113;
localparam        CSH_CQE_STATUS_W         = 15;
