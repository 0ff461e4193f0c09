// ============================================================================
// csh_gl_reset_tb.v
// Gate-level reset from unknown state
// ============================================================================

`timescale 1ns / 1ps

module csh_gl_reset_tb;

`include "csh_params.vh"
`include "csh_msg.vh"

  // --------------------------------------------------------------------------
  // Run lengths
  // --------------------------------------------------------------------------
  localparam RESET_CYCLES = 16;
  localparam CHECK_CYCLES = 500;
  localparam NUM_CONTROLS = 22;

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  reg clk;
  reg rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // --------------------------------------------------------------------------
  // Inputs
  // --------------------------------------------------------------------------
  reg                      s_axil_awvalid;
  reg  [CSH_BAR0_AW-1:0]   s_axil_awaddr;
  reg                      s_axil_wvalid;
  reg  [CSH_REG_W-1:0]     s_axil_wdata;
  reg  [CSH_REG_W/8-1:0]   s_axil_wstrb;
  reg                      s_axil_bready;
  reg                      s_axil_arvalid;
  reg  [CSH_BAR0_AW-1:0]   s_axil_araddr;
  reg                      s_axil_rready;
  reg                      m_axi_host_awready;
  reg                      m_axi_host_wready;
  reg                      m_axi_host_bvalid;
  reg  [CSH_HID_W-1:0]     m_axi_host_bid;
  reg  [CSH_RESP_W-1:0]    m_axi_host_bresp;
  reg                      m_axi_host_arready;
  reg                      m_axi_host_rvalid;
  reg  [CSH_HID_W-1:0]     m_axi_host_rid;
  reg  [CSH_HDATA_W-1:0]   m_axi_host_rdata;
  reg  [CSH_RESP_W-1:0]    m_axi_host_rresp;
  reg                      m_axi_host_rlast;
  reg                      m_axi_buf_awready;
  reg                      m_axi_buf_wready;
  reg                      m_axi_buf_bvalid;
  reg  [CSH_RESP_W-1:0]    m_axi_buf_bresp;
  reg                      m_axi_buf_arready;
  reg                      m_axi_buf_rvalid;
  reg  [CSH_HDATA_W-1:0]   m_axi_buf_rdata;
  reg  [CSH_RESP_W-1:0]    m_axi_buf_rresp;
  reg                      m_axi_buf_rlast;
  reg                      apb_psel;
  reg                      apb_penable;
  reg                      apb_pwrite;
  reg  [CSH_APB_AW-1:0]    apb_paddr;
  reg  [CSH_REG_W-1:0]     apb_pwdata;
  reg                      be_cmd_ready;
  reg                      be_abort_ready;
  reg                      be_slot_valid;
  reg  [CSH_CTX_W-1:0]     be_slot_ctx;
  reg  [CSH_CHUNK_W-1:0]   be_slot_chunk;
  reg  [CSH_BUF_AW-1:0]    be_slot_addr;
  reg                      be_slot_err;
  reg                      be_chunk_ready;
  reg                      be_done_valid;
  reg  [CSH_CTX_W-1:0]     be_done_ctx;
  reg  [CSH_STATUS_W-1:0]  be_done_status;
  reg  [CSH_SLOTCNT_W-1:0] be_done_slots;
  reg                      msix_enable;
  reg                      msix_fn_mask;

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  wire                      s_axil_awready;
  wire                      s_axil_wready;
  wire                      s_axil_bvalid;
  wire [CSH_RESP_W-1:0]     s_axil_bresp;
  wire                      s_axil_arready;
  wire                      s_axil_rvalid;
  wire [CSH_REG_W-1:0]      s_axil_rdata;
  wire [CSH_RESP_W-1:0]     s_axil_rresp;
  wire                      m_axi_host_awvalid;
  wire [CSH_HID_W-1:0]      m_axi_host_awid;
  wire [CSH_HADDR_W-1:0]    m_axi_host_awaddr;
  wire [CSH_AXLEN_W-1:0]    m_axi_host_awlen;
  wire [CSH_AXSIZE_W-1:0]   m_axi_host_awsize;
  wire [CSH_AXBURST_W-1:0]  m_axi_host_awburst;
  wire                      m_axi_host_wvalid;
  wire [CSH_HDATA_W-1:0]    m_axi_host_wdata;
  wire [CSH_HSTRB_W-1:0]    m_axi_host_wstrb;
  wire                      m_axi_host_wlast;
  wire                      m_axi_host_bready;
  wire                      m_axi_host_arvalid;
  wire [CSH_HID_W-1:0]      m_axi_host_arid;
  wire [CSH_HADDR_W-1:0]    m_axi_host_araddr;
  wire [CSH_AXLEN_W-1:0]    m_axi_host_arlen;
  wire [CSH_AXSIZE_W-1:0]   m_axi_host_arsize;
  wire [CSH_AXBURST_W-1:0]  m_axi_host_arburst;
  wire                      m_axi_host_rready;
  wire                      m_axi_buf_awvalid;
  wire [CSH_BUF_AW-1:0]     m_axi_buf_awaddr;
  wire [CSH_AXLEN_W-1:0]    m_axi_buf_awlen;
  wire [CSH_AXSIZE_W-1:0]   m_axi_buf_awsize;
  wire [CSH_AXBURST_W-1:0]  m_axi_buf_awburst;
  wire                      m_axi_buf_wvalid;
  wire [CSH_HDATA_W-1:0]    m_axi_buf_wdata;
  wire [CSH_HSTRB_W-1:0]    m_axi_buf_wstrb;
  wire                      m_axi_buf_wlast;
  wire                      m_axi_buf_bready;
  wire                      m_axi_buf_arvalid;
  wire [CSH_BUF_AW-1:0]     m_axi_buf_araddr;
  wire [CSH_AXLEN_W-1:0]    m_axi_buf_arlen;
  wire [CSH_AXSIZE_W-1:0]   m_axi_buf_arsize;
  wire [CSH_AXBURST_W-1:0]  m_axi_buf_arburst;
  wire                      m_axi_buf_rready;
  wire                      apb_pready;
  wire [CSH_REG_W-1:0]      apb_prdata;
  wire                      apb_pslverr;
  wire                      be_cmd_valid;
  wire [CSH_CTX_W-1:0]      be_cmd_ctx;
  wire [CSH_OPC_W-1:0]      be_cmd_opcode;
  wire [CSH_NSID_W-1:0]     be_cmd_nsid;
  wire [CSH_LBA_W-1:0]      be_cmd_slba;
  wire [CSH_NLB_W-1:0]      be_cmd_nlb;
  wire                      be_cmd_fua;
  wire [CSH_SLOTCNT_W-1:0]  be_cmd_chunks;
  wire [CSH_QID_W-1:0]      be_cmd_sqid;
  wire [CSH_CID_W-1:0]      be_cmd_cid;
  wire [CSH_SEQ_W-1:0]      be_cmd_seq;
  wire                      be_abort_valid;
  wire [CSH_ABK_W-1:0]      be_abort_kind;
  wire [CSH_QID_W-1:0]      be_abort_sqid;
  wire [CSH_CID_W-1:0]      be_abort_cid;
  wire [CSH_SEQ_W-1:0]      be_abort_seq;
  wire                      be_slot_ready;
  wire                      be_chunk_valid;
  wire [CSH_CTX_W-1:0]      be_chunk_ctx;
  wire [CSH_CHUNK_W-1:0]    be_chunk_chunk;
  wire [CSH_BUF_AW-1:0]     be_chunk_addr;
  wire                      be_chunk_err;
  wire                      be_done_ready;
  wire                      fw_irq;

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------
  csh_nvme u_dut (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axil_awvalid     (s_axil_awvalid),
    .s_axil_awready     (s_axil_awready),
    .s_axil_awaddr      (s_axil_awaddr),
    .s_axil_wvalid      (s_axil_wvalid),
    .s_axil_wready      (s_axil_wready),
    .s_axil_wdata       (s_axil_wdata),
    .s_axil_wstrb       (s_axil_wstrb),
    .s_axil_bvalid      (s_axil_bvalid),
    .s_axil_bready      (s_axil_bready),
    .s_axil_bresp       (s_axil_bresp),
    .s_axil_arvalid     (s_axil_arvalid),
    .s_axil_arready     (s_axil_arready),
    .s_axil_araddr      (s_axil_araddr),
    .s_axil_rvalid      (s_axil_rvalid),
    .s_axil_rready      (s_axil_rready),
    .s_axil_rdata       (s_axil_rdata),
    .s_axil_rresp       (s_axil_rresp),
    .m_axi_host_awvalid (m_axi_host_awvalid),
    .m_axi_host_awready (m_axi_host_awready),
    .m_axi_host_awid    (m_axi_host_awid),
    .m_axi_host_awaddr  (m_axi_host_awaddr),
    .m_axi_host_awlen   (m_axi_host_awlen),
    .m_axi_host_awsize  (m_axi_host_awsize),
    .m_axi_host_awburst (m_axi_host_awburst),
    .m_axi_host_wvalid  (m_axi_host_wvalid),
    .m_axi_host_wready  (m_axi_host_wready),
    .m_axi_host_wdata   (m_axi_host_wdata),
    .m_axi_host_wstrb   (m_axi_host_wstrb),
    .m_axi_host_wlast   (m_axi_host_wlast),
    .m_axi_host_bvalid  (m_axi_host_bvalid),
    .m_axi_host_bready  (m_axi_host_bready),
    .m_axi_host_bid     (m_axi_host_bid),
    .m_axi_host_bresp   (m_axi_host_bresp),
    .m_axi_host_arvalid (m_axi_host_arvalid),
    .m_axi_host_arready (m_axi_host_arready),
    .m_axi_host_arid    (m_axi_host_arid),
    .m_axi_host_araddr  (m_axi_host_araddr),
    .m_axi_host_arlen   (m_axi_host_arlen),
    .m_axi_host_arsize  (m_axi_host_arsize),
    .m_axi_host_arburst (m_axi_host_arburst),
    .m_axi_host_rvalid  (m_axi_host_rvalid),
    .m_axi_host_rready  (m_axi_host_rready),
    .m_axi_host_rid     (m_axi_host_rid),
    .m_axi_host_rdata   (m_axi_host_rdata),
    .m_axi_host_rresp   (m_axi_host_rresp),
    .m_axi_host_rlast   (m_axi_host_rlast),
    .m_axi_buf_awvalid  (m_axi_buf_awvalid),
    .m_axi_buf_awready  (m_axi_buf_awready),
    .m_axi_buf_awaddr   (m_axi_buf_awaddr),
    .m_axi_buf_awlen    (m_axi_buf_awlen),
    .m_axi_buf_awsize   (m_axi_buf_awsize),
    .m_axi_buf_awburst  (m_axi_buf_awburst),
    .m_axi_buf_wvalid   (m_axi_buf_wvalid),
    .m_axi_buf_wready   (m_axi_buf_wready),
    .m_axi_buf_wdata    (m_axi_buf_wdata),
    .m_axi_buf_wstrb    (m_axi_buf_wstrb),
    .m_axi_buf_wlast    (m_axi_buf_wlast),
    .m_axi_buf_bvalid   (m_axi_buf_bvalid),
    .m_axi_buf_bready   (m_axi_buf_bready),
    .m_axi_buf_bresp    (m_axi_buf_bresp),
    .m_axi_buf_arvalid  (m_axi_buf_arvalid),
    .m_axi_buf_arready  (m_axi_buf_arready),
    .m_axi_buf_araddr   (m_axi_buf_araddr),
    .m_axi_buf_arlen    (m_axi_buf_arlen),
    .m_axi_buf_arsize   (m_axi_buf_arsize),
    .m_axi_buf_arburst  (m_axi_buf_arburst),
    .m_axi_buf_rvalid   (m_axi_buf_rvalid),
    .m_axi_buf_rready   (m_axi_buf_rready),
    .m_axi_buf_rdata    (m_axi_buf_rdata),
    .m_axi_buf_rresp    (m_axi_buf_rresp),
    .m_axi_buf_rlast    (m_axi_buf_rlast),
    .apb_psel           (apb_psel),
    .apb_penable        (apb_penable),
    .apb_pwrite         (apb_pwrite),
    .apb_paddr          (apb_paddr),
    .apb_pwdata         (apb_pwdata),
    .apb_pready         (apb_pready),
    .apb_prdata         (apb_prdata),
    .apb_pslverr        (apb_pslverr),
    .be_cmd_valid       (be_cmd_valid),
    .be_cmd_ready       (be_cmd_ready),
    .be_cmd_ctx         (be_cmd_ctx),
    .be_cmd_opcode      (be_cmd_opcode),
    .be_cmd_nsid        (be_cmd_nsid),
    .be_cmd_slba        (be_cmd_slba),
    .be_cmd_nlb         (be_cmd_nlb),
    .be_cmd_fua         (be_cmd_fua),
    .be_cmd_chunks      (be_cmd_chunks),
    .be_cmd_sqid        (be_cmd_sqid),
    .be_cmd_cid         (be_cmd_cid),
    .be_cmd_seq         (be_cmd_seq),
    .be_abort_valid     (be_abort_valid),
    .be_abort_ready     (be_abort_ready),
    .be_abort_kind      (be_abort_kind),
    .be_abort_sqid      (be_abort_sqid),
    .be_abort_cid       (be_abort_cid),
    .be_abort_seq       (be_abort_seq),
    .be_slot_valid      (be_slot_valid),
    .be_slot_ready      (be_slot_ready),
    .be_slot_ctx        (be_slot_ctx),
    .be_slot_chunk      (be_slot_chunk),
    .be_slot_addr       (be_slot_addr),
    .be_slot_err        (be_slot_err),
    .be_chunk_valid     (be_chunk_valid),
    .be_chunk_ready     (be_chunk_ready),
    .be_chunk_ctx       (be_chunk_ctx),
    .be_chunk_chunk     (be_chunk_chunk),
    .be_chunk_addr      (be_chunk_addr),
    .be_chunk_err       (be_chunk_err),
    .be_done_valid      (be_done_valid),
    .be_done_ready      (be_done_ready),
    .be_done_ctx        (be_done_ctx),
    .be_done_status     (be_done_status),
    .be_done_slots      (be_done_slots),
    .msix_enable        (msix_enable),
    .msix_fn_mask       (msix_fn_mask),
    .fw_irq             (fw_irq)
  );

  // --------------------------------------------------------------------------
  // Idle inputs
  // --------------------------------------------------------------------------
  // Every partner is idle with its ready inputs high, so any valid output
  // that comes out unknown would also be taken as a transfer.
  initial begin
    s_axil_awvalid     = 1'b0;
    s_axil_awaddr      = {CSH_BAR0_AW{1'b0}};
    s_axil_wvalid      = 1'b0;
    s_axil_wdata       = {CSH_REG_W{1'b0}};
    s_axil_wstrb       = {CSH_REG_W/8{1'b0}};
    s_axil_bready      = 1'b1;
    s_axil_arvalid     = 1'b0;
    s_axil_araddr      = {CSH_BAR0_AW{1'b0}};
    s_axil_rready      = 1'b1;
    m_axi_host_awready = 1'b1;
    m_axi_host_wready  = 1'b1;
    m_axi_host_bvalid  = 1'b0;
    m_axi_host_bid     = {CSH_HID_W{1'b0}};
    m_axi_host_bresp   = {CSH_RESP_W{1'b0}};
    m_axi_host_arready = 1'b1;
    m_axi_host_rvalid  = 1'b0;
    m_axi_host_rid     = {CSH_HID_W{1'b0}};
    m_axi_host_rdata   = {CSH_HDATA_W{1'b0}};
    m_axi_host_rresp   = {CSH_RESP_W{1'b0}};
    m_axi_host_rlast   = 1'b0;
    m_axi_buf_awready  = 1'b1;
    m_axi_buf_wready   = 1'b1;
    m_axi_buf_bvalid   = 1'b0;
    m_axi_buf_bresp    = {CSH_RESP_W{1'b0}};
    m_axi_buf_arready  = 1'b1;
    m_axi_buf_rvalid   = 1'b0;
    m_axi_buf_rdata    = {CSH_HDATA_W{1'b0}};
    m_axi_buf_rresp    = {CSH_RESP_W{1'b0}};
    m_axi_buf_rlast    = 1'b0;
    apb_psel           = 1'b0;
    apb_penable        = 1'b0;
    apb_pwrite         = 1'b0;
    apb_paddr          = {CSH_APB_AW{1'b0}};
    apb_pwdata         = {CSH_REG_W{1'b0}};
    be_cmd_ready       = 1'b1;
    be_abort_ready     = 1'b1;
    be_slot_valid      = 1'b0;
    be_slot_ctx        = {CSH_CTX_W{1'b0}};
    be_slot_chunk      = {CSH_CHUNK_W{1'b0}};
    be_slot_addr       = {CSH_BUF_AW{1'b0}};
    be_slot_err        = 1'b0;
    be_chunk_ready     = 1'b1;
    be_done_valid      = 1'b0;
    be_done_ctx        = {CSH_CTX_W{1'b0}};
    be_done_status     = {CSH_STATUS_W{1'b0}};
    be_done_slots      = {CSH_SLOTCNT_W{1'b0}};
    msix_enable        = 1'b1;
    msix_fn_mask       = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------
  wire [NUM_CONTROLS-1:0] control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_host_awvalid,
    m_axi_host_wvalid,
    m_axi_host_bready,
    m_axi_host_arvalid,
    m_axi_host_rready,
    m_axi_buf_awvalid,
    m_axi_buf_wvalid,
    m_axi_buf_bready,
    m_axi_buf_arvalid,
    m_axi_buf_rready,
    apb_pready,
    be_cmd_valid,
    be_abort_valid,
    be_slot_ready,
    be_chunk_valid,
    be_done_ready,
    fw_irq
  };

  // Same order as the concatenation above, most significant first
  function [8*24-1:0] control_name;
    input integer index;
    begin
      case (NUM_CONTROLS - 1 - index)
        0:       control_name = "s_axil_awready";
        1:       control_name = "s_axil_wready";
        2:       control_name = "s_axil_bvalid";
        3:       control_name = "s_axil_arready";
        4:       control_name = "s_axil_rvalid";
        5:       control_name = "m_axi_host_awvalid";
        6:       control_name = "m_axi_host_wvalid";
        7:       control_name = "m_axi_host_bready";
        8:       control_name = "m_axi_host_arvalid";
        9:       control_name = "m_axi_host_rready";
        10:      control_name = "m_axi_buf_awvalid";
        11:      control_name = "m_axi_buf_wvalid";
        12:      control_name = "m_axi_buf_bready";
        13:      control_name = "m_axi_buf_arvalid";
        14:      control_name = "m_axi_buf_rready";
        15:      control_name = "apb_pready";
        16:      control_name = "be_cmd_valid";
        17:      control_name = "be_abort_valid";
        18:      control_name = "be_slot_ready";
        19:      control_name = "be_chunk_valid";
        20:      control_name = "be_done_ready";
        21:      control_name = "fw_irq";
        default: control_name = "unknown";
      endcase
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reset and check
  // --------------------------------------------------------------------------
  reg [NUM_CONTROLS-1:0] control_failed;
  integer                bad_cycles [0:NUM_CONTROLS-1];
  integer                first_bad  [0:NUM_CONTROLS-1];
  integer                cycle;
  integer                index;
  integer                failures;

  initial begin
    control_failed = {NUM_CONTROLS{1'b0}};
    for (index = 0; index < NUM_CONTROLS; index = index + 1) begin
      bad_cycles[index] = 0;
      first_bad[index]  = -1;
    end

    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);

    // Release between clock edges so that recovery is never in question
    @(negedge clk);
    rst_n = 1'b1;
    $display("reset released after %0d cycles at %0t", RESET_CYCLES, $time);

    // Sample in the middle of each cycle, once the edge has settled
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      if (cycle != 0) begin
        @(negedge clk);
      end
      #0.5;
      for (index = 0; index < NUM_CONTROLS; index = index + 1) begin
        if (control[index] !== 1'b0 && control[index] !== 1'b1) begin
          if (!control_failed[index]) begin
            first_bad[index] = cycle;
          end
          control_failed[index] = 1'b1;
          bad_cycles[index]     = bad_cycles[index] + 1;
        end
      end
    end

    // Report
    failures = 0;
    for (index = NUM_CONTROLS - 1; index >= 0; index = index - 1) begin
      if (control_failed[index]) begin
        failures = failures + 1;
        $display("ERROR %0s is unknown in %0d of %0d cycles after reset release, first in cycle %0d",
                 control_name(index), bad_cycles[index], CHECK_CYCLES, first_bad[index]);
      end
    end
    $display("checked %0d control outputs in %0d cycles after reset release",
             NUM_CONTROLS, CHECK_CYCLES);
    if (failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d control outputs unknown", failures);
      $fatal(1);
    end
  end

endmodule
