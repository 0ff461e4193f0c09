// ============================================================================
// csh_tb_pkg.sv
// Shared testbench constants, types and data patterns
// ============================================================================

`timescale 1ns / 1ps

package csh_tb_pkg;

  // --------------------------------------------------------------------------
  // Error accounting
  // --------------------------------------------------------------------------
  int unsigned error_count = 0;
  int unsigned error_limit = 50;
  longint unsigned cycle = 0;

  function automatic void tb_error(string text);
    error_count++;
    $display("ERROR [%0d] %s", cycle, text);
    if (error_count >= error_limit) begin
      $display("ERROR [%0d] error limit of %0d reached, stopping", cycle, error_limit);
      $finish;
    end
  endfunction

  function automatic void tb_info(string text);
    $display("INFO  [%0d] %s", cycle, text);
  endfunction

  // --------------------------------------------------------------------------
  // BAR0 registers
  // --------------------------------------------------------------------------
  localparam bit [13:0] BAR_CAP_LO    = 14'h0000;
  localparam bit [13:0] BAR_CAP_HI    = 14'h0004;
  localparam bit [13:0] BAR_VS        = 14'h0008;
  localparam bit [13:0] BAR_INTMS     = 14'h000C;
  localparam bit [13:0] BAR_INTMC     = 14'h0010;
  localparam bit [13:0] BAR_CC        = 14'h0014;
  localparam bit [13:0] BAR_CSTS      = 14'h001C;
  localparam bit [13:0] BAR_NSSR      = 14'h0020;
  localparam bit [13:0] BAR_AQA       = 14'h0024;
  localparam bit [13:0] BAR_ASQ_LO    = 14'h0028;
  localparam bit [13:0] BAR_ASQ_HI    = 14'h002C;
  localparam bit [13:0] BAR_ACQ_LO    = 14'h0030;
  localparam bit [13:0] BAR_ACQ_HI    = 14'h0034;
  localparam bit [13:0] BAR_DOORBELL  = 14'h1000;
  localparam bit [13:0] BAR_MSIX      = 14'h2000;
  localparam bit [13:0] BAR_PBA       = 14'h3000;

  localparam int NUM_QUEUES    = 33;
  localparam int NUM_CTX       = 256;
  localparam int ADMIN_RESERVE = 8;
  localparam int NUM_VECTORS   = 33;
  localparam int NUM_NS        = 4;
  localparam int CHUNK_BYTES   = 4096;
  localparam int PAGE_BYTES    = 4096;
  localparam int MDTS_BYTES    = 262144;

  function automatic bit [13:0] sq_tail_doorbell(int qid);
    return BAR_DOORBELL + 14'(8 * qid);
  endfunction

  function automatic bit [13:0] cq_head_doorbell(int qid);
    return BAR_DOORBELL + 14'(8 * qid + 4);
  endfunction

  // --------------------------------------------------------------------------
  // Opcodes
  // --------------------------------------------------------------------------
  localparam bit [7:0] OPC_FLUSH           = 8'h00;
  localparam bit [7:0] OPC_WRITE           = 8'h01;
  localparam bit [7:0] OPC_READ            = 8'h02;

  localparam bit [7:0] ADM_DELETE_SQ       = 8'h00;
  localparam bit [7:0] ADM_CREATE_SQ       = 8'h01;
  localparam bit [7:0] ADM_DELETE_CQ       = 8'h04;
  localparam bit [7:0] ADM_CREATE_CQ       = 8'h05;
  localparam bit [7:0] ADM_IDENTIFY        = 8'h06;
  localparam bit [7:0] ADM_ABORT           = 8'h08;
  localparam bit [7:0] ADM_SET_FEATURES    = 8'h09;
  localparam bit [7:0] ADM_GET_FEATURES    = 8'h0A;
  localparam bit [7:0] ADM_ASYNC_EVENT     = 8'h0C;
  localparam bit [7:0] ADM_FW_DOWNLOAD     = 8'h11;

  localparam bit [7:0] FID_ARBITRATION     = 8'h01;
  localparam bit [7:0] FID_NUM_QUEUES      = 8'h07;
  localparam bit [7:0] FID_INT_COALESCING  = 8'h08;

  // --------------------------------------------------------------------------
  // Statuses as {DNR, M, CRD, SCT, SC}
  // --------------------------------------------------------------------------
  localparam bit [14:0] ST_SUCCESS         = 15'h0000;
  localparam bit [14:0] ST_INVALID_OPCODE  = 15'h4001;
  localparam bit [14:0] ST_INVALID_FIELD   = 15'h4002;
  localparam bit [14:0] ST_DATA_XFER_ERROR = 15'h0004;
  localparam bit [14:0] ST_INTERNAL_ERROR  = 15'h0006;
  localparam bit [14:0] ST_ABORT_REQUESTED = 15'h0007;
  localparam bit [14:0] ST_INVALID_NS      = 15'h400B;
  localparam bit [14:0] ST_PRP_OFFSET      = 15'h4013;
  localparam bit [14:0] ST_LBA_RANGE       = 15'h4080;
  localparam bit [14:0] ST_INVALID_QID     = 15'h4101;
  localparam bit [14:0] ST_INVALID_QSIZE   = 15'h4102;
  localparam bit [14:0] ST_INVALID_QDEL    = 15'h410C;
  localparam bit [14:0] ST_UNRECOVERED     = 15'h0281;

  function automatic string status_name(bit [14:0] status);
    case (status & 15'h07FF)
      15'h0000: return "success";
      15'h0001: return "invalid opcode";
      15'h0002: return "invalid field";
      15'h0004: return "data transfer error";
      15'h0006: return "internal error";
      15'h0007: return "abort requested";
      15'h000B: return "invalid namespace";
      15'h0013: return "PRP offset invalid";
      15'h0080: return "LBA out of range";
      15'h0281: return "unrecovered read error";
      default:  return $sformatf("status %04h", status);
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Host memory layout
  // --------------------------------------------------------------------------
  localparam longint unsigned HOST_QUEUE_BASE  = 64'h0000_0001_0000_0000;
  localparam longint unsigned HOST_LIST_BASE   = 64'h0000_0002_0000_0000;
  localparam longint unsigned HOST_DATA_BASE   = 64'h0000_0003_0000_0000;
  localparam longint unsigned HOST_ADMIN_BASE  = 64'h0000_0004_0000_0000;
  localparam longint unsigned HOST_MSIX_BASE   = 64'h0000_0000_FEE0_0000;
  localparam longint unsigned HOST_MSIX_SPAN   = 64'h0000_0000_0000_1000;

  function automatic longint unsigned msix_address(int vector);
    return HOST_MSIX_BASE + 64'(vector) * 16;
  endfunction

  function automatic bit [31:0] msix_data(int vector);
    return 32'h4D58_0000 | 32'(vector);
  endfunction

  // --------------------------------------------------------------------------
  // Buffer memory layout
  // --------------------------------------------------------------------------
  localparam bit [31:0] BUF_SLOT_BASE  = 32'h0010_0000;
  localparam int        BUF_SLOTS      = 512;
  localparam bit [31:0] BUF_FW_BASE    = 32'h0080_0000;
  localparam bit [31:0] BUF_FW_IMAGE   = 32'h1000_0000;

  // --------------------------------------------------------------------------
  // Data patterns
  // --------------------------------------------------------------------------

  // Unwritten flash content, a hash of its location
  function automatic bit [7:0] flash_pattern(int unsigned nsid, longint unsigned lba,
                                             int unsigned offset);
    bit [31:0] h;
    h = nsid * 32'h9E37_79B1 ^ lba[31:0] * 32'h85EB_CA6B ^ lba[63:32] * 32'hC2B2_AE35;
    h = h ^ (offset * 32'h27D4_EB2F);
    h = h ^ (h >> 15);
    h = h * 32'h2C1B_3C6D;
    h = h ^ (h >> 13);
    return h[7:0];
  endfunction

  // Host write-data source for Write commands
  function automatic bit [7:0] host_pattern(int unsigned tag, int unsigned offset);
    bit [31:0] h;
    h = (tag * 32'h0101_6A09) ^ (offset * 32'h0001_1F35) ^ 32'h5BD1_E995;
    h = h ^ (h >> 11);
    h = h * 32'h1B87_3593;
    return h[15:8];
  endfunction

  // Identify data that the firmware model returns
  function automatic bit [7:0] identify_byte(int unsigned cns, int unsigned nsid,
                                             int unsigned offset);
    case (cns)
      1: begin
        if (offset < 2) return (offset == 0) ? 8'h86 : 8'h80;
        if (offset >= 4 && offset < 24) return 8'h30 + 8'(offset % 10);
        if (offset == 77) return 8'd6;
        if (offset == 512) return 8'h66;
        if (offset == 513) return 8'h44;
        if (offset == 516) return 8'd4;
        return 8'(offset * 7 + 3);
      end
      0: begin
        if (offset < 8) return 8'(nsid * 16 + offset);
        return 8'(offset * 13 + nsid);
      end
      default: return 8'(offset + cns);
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Submission entries
  // --------------------------------------------------------------------------
  typedef bit [31:0] sqe_t [16];

  function automatic bit [14:0] cqe_status(bit [31:0] dw3);
    return dw3[31:17];
  endfunction

  // --------------------------------------------------------------------------
  // Random streams
  // --------------------------------------------------------------------------
  // Every $urandom call of the simulator draws from one sequence, so two
  // models drawing in the same time step would take their values in the
  // order the simulator runs them, and that order changes between the RTL
  // and netlist builds. Each model therefore draws from a stream of its own,
  // seeded from +SEED and its name.
  class csh_tb_rng;
    bit [63:0] state;

    function new(string name);
      int unsigned seed = 1;
      void'($value$plusargs("SEED=%d", seed));
      state = 64'(seed);
      foreach (name[i]) state = (state ^ 64'(name[i])) * 64'h0000_0100_0000_01B3;
    endfunction

    function int unsigned next();
      bit [63:0] mix;
      state += 64'h9E37_79B9_7F4A_7C15;
      mix = state;
      mix = (mix ^ (mix >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      mix = (mix ^ (mix >> 27)) * 64'h94D0_49BB_1331_11EB;
      return 32'(mix ^ (mix >> 31));
    endfunction
  endclass

endpackage
