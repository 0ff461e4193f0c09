// ============================================================================
// csh_tb_top.sv
// Top-level testbench for csh_nvme
// ============================================================================

`timescale 1ns / 1ps

module csh_tb_top;
  import csh_tb_pkg::*;

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic rst_n_next;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Reset is low from time 0 and changes on a clock edge. Masters look one
  // edge ahead, so they can drive a request in the first cycle after release.
  initial begin
    // A falling edge at time 0 resets the flops whatever their initial value
    rst_n = 1'b1;
    #0.1 rst_n = 1'b0;
    forever begin
      @(posedge clk);
      rst_n <= rst_n_next;
    end
  end

  always @(posedge clk) cycle++;

  // --------------------------------------------------------------------------
  // DUT ports
  // --------------------------------------------------------------------------
  logic         s_axil_awvalid;
  logic         s_axil_awready;
  logic [13:0]  s_axil_awaddr;
  logic         s_axil_wvalid;
  logic         s_axil_wready;
  logic [31:0]  s_axil_wdata;
  logic [3:0]   s_axil_wstrb;
  logic         s_axil_bvalid;
  logic         s_axil_bready;
  logic [1:0]   s_axil_bresp;
  logic         s_axil_arvalid;
  logic         s_axil_arready;
  logic [13:0]  s_axil_araddr;
  logic         s_axil_rvalid;
  logic         s_axil_rready;
  logic [31:0]  s_axil_rdata;
  logic [1:0]   s_axil_rresp;

  logic         m_axi_host_awvalid;
  logic         m_axi_host_awready;
  logic [4:0]   m_axi_host_awid;
  logic [63:0]  m_axi_host_awaddr;
  logic [7:0]   m_axi_host_awlen;
  logic [2:0]   m_axi_host_awsize;
  logic [1:0]   m_axi_host_awburst;
  logic         m_axi_host_wvalid;
  logic         m_axi_host_wready;
  logic [255:0] m_axi_host_wdata;
  logic [31:0]  m_axi_host_wstrb;
  logic         m_axi_host_wlast;
  logic         m_axi_host_bvalid;
  logic         m_axi_host_bready;
  logic [4:0]   m_axi_host_bid;
  logic [1:0]   m_axi_host_bresp;
  logic         m_axi_host_arvalid;
  logic         m_axi_host_arready;
  logic [4:0]   m_axi_host_arid;
  logic [63:0]  m_axi_host_araddr;
  logic [7:0]   m_axi_host_arlen;
  logic [2:0]   m_axi_host_arsize;
  logic [1:0]   m_axi_host_arburst;
  logic         m_axi_host_rvalid;
  logic         m_axi_host_rready;
  logic [4:0]   m_axi_host_rid;
  logic [255:0] m_axi_host_rdata;
  logic [1:0]   m_axi_host_rresp;
  logic         m_axi_host_rlast;

  logic         m_axi_buf_awvalid;
  logic         m_axi_buf_awready;
  logic [31:0]  m_axi_buf_awaddr;
  logic [7:0]   m_axi_buf_awlen;
  logic [2:0]   m_axi_buf_awsize;
  logic [1:0]   m_axi_buf_awburst;
  logic         m_axi_buf_wvalid;
  logic         m_axi_buf_wready;
  logic [255:0] m_axi_buf_wdata;
  logic [31:0]  m_axi_buf_wstrb;
  logic         m_axi_buf_wlast;
  logic         m_axi_buf_bvalid;
  logic         m_axi_buf_bready;
  logic [1:0]   m_axi_buf_bresp;
  logic         m_axi_buf_arvalid;
  logic         m_axi_buf_arready;
  logic [31:0]  m_axi_buf_araddr;
  logic [7:0]   m_axi_buf_arlen;
  logic [2:0]   m_axi_buf_arsize;
  logic [1:0]   m_axi_buf_arburst;
  logic         m_axi_buf_rvalid;
  logic         m_axi_buf_rready;
  logic [255:0] m_axi_buf_rdata;
  logic [1:0]   m_axi_buf_rresp;
  logic         m_axi_buf_rlast;

  logic         apb_psel;
  logic         apb_penable;
  logic         apb_pwrite;
  logic [11:0]  apb_paddr;
  logic [31:0]  apb_pwdata;
  logic         apb_pready;
  logic [31:0]  apb_prdata;
  logic         apb_pslverr;

  logic         be_cmd_valid;
  logic         be_cmd_ready;
  logic [7:0]   be_cmd_ctx;
  logic [7:0]   be_cmd_opcode;
  logic [31:0]  be_cmd_nsid;
  logic [63:0]  be_cmd_slba;
  logic [15:0]  be_cmd_nlb;
  logic         be_cmd_fua;
  logic [6:0]   be_cmd_chunks;
  logic [5:0]   be_cmd_sqid;
  logic [15:0]  be_cmd_cid;
  logic [15:0]  be_cmd_seq;
  logic         be_abort_valid;
  logic         be_abort_ready;
  logic [1:0]   be_abort_kind;
  logic [5:0]   be_abort_sqid;
  logic [15:0]  be_abort_cid;
  logic [15:0]  be_abort_seq;
  logic         be_slot_valid;
  logic         be_slot_ready;
  logic [7:0]   be_slot_ctx;
  logic [5:0]   be_slot_chunk;
  logic [31:0]  be_slot_addr;
  logic         be_slot_err;
  logic         be_chunk_valid;
  logic         be_chunk_ready;
  logic [7:0]   be_chunk_ctx;
  logic [5:0]   be_chunk_chunk;
  logic [31:0]  be_chunk_addr;
  logic         be_chunk_err;
  logic         be_done_valid;
  logic         be_done_ready;
  logic [7:0]   be_done_ctx;
  logic [14:0]  be_done_status;
  logic [6:0]   be_done_slots;

  logic         msix_enable;
  logic         msix_fn_mask;
  logic         fw_irq;

  initial begin
    msix_enable = 1'b1;
    msix_fn_mask = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  csh_nvme u_dut (
    `include "dv/tb/csh_nvme_conn.vh"
  );

  // --------------------------------------------------------------------------
  // Environment models
  // --------------------------------------------------------------------------
  csh_host_mem u_host_mem (
    .clk     (clk),
    .rst_n   (rst_n_next),
    .awvalid (m_axi_host_awvalid),
    .awready (m_axi_host_awready),
    .awid    (m_axi_host_awid),
    .awaddr  (m_axi_host_awaddr),
    .awlen   (m_axi_host_awlen),
    .awsize  (m_axi_host_awsize),
    .awburst (m_axi_host_awburst),
    .wvalid  (m_axi_host_wvalid),
    .wready  (m_axi_host_wready),
    .wdata   (m_axi_host_wdata),
    .wstrb   (m_axi_host_wstrb),
    .wlast   (m_axi_host_wlast),
    .bvalid  (m_axi_host_bvalid),
    .bready  (m_axi_host_bready),
    .bid     (m_axi_host_bid),
    .bresp   (m_axi_host_bresp),
    .arvalid (m_axi_host_arvalid),
    .arready (m_axi_host_arready),
    .arid    (m_axi_host_arid),
    .araddr  (m_axi_host_araddr),
    .arlen   (m_axi_host_arlen),
    .arsize  (m_axi_host_arsize),
    .arburst (m_axi_host_arburst),
    .rvalid  (m_axi_host_rvalid),
    .rready  (m_axi_host_rready),
    .rid     (m_axi_host_rid),
    .rdata   (m_axi_host_rdata),
    .rresp   (m_axi_host_rresp),
    .rlast   (m_axi_host_rlast)
  );

  csh_buf_mem u_buf_mem (
    .clk     (clk),
    .rst_n   (rst_n_next),
    .awvalid (m_axi_buf_awvalid),
    .awready (m_axi_buf_awready),
    .awaddr  (m_axi_buf_awaddr),
    .awlen   (m_axi_buf_awlen),
    .awsize  (m_axi_buf_awsize),
    .awburst (m_axi_buf_awburst),
    .wvalid  (m_axi_buf_wvalid),
    .wready  (m_axi_buf_wready),
    .wdata   (m_axi_buf_wdata),
    .wstrb   (m_axi_buf_wstrb),
    .wlast   (m_axi_buf_wlast),
    .bvalid  (m_axi_buf_bvalid),
    .bready  (m_axi_buf_bready),
    .bresp   (m_axi_buf_bresp),
    .arvalid (m_axi_buf_arvalid),
    .arready (m_axi_buf_arready),
    .araddr  (m_axi_buf_araddr),
    .arlen   (m_axi_buf_arlen),
    .arsize  (m_axi_buf_arsize),
    .arburst (m_axi_buf_arburst),
    .rvalid  (m_axi_buf_rvalid),
    .rready  (m_axi_buf_rready),
    .rdata   (m_axi_buf_rdata),
    .rresp   (m_axi_buf_rresp),
    .rlast   (m_axi_buf_rlast)
  );

  csh_be_model u_be (
    .clk          (clk),
    .rst_n        (rst_n_next),
    .cmd_valid    (be_cmd_valid),
    .cmd_ready    (be_cmd_ready),
    .cmd_ctx      (be_cmd_ctx),
    .cmd_opcode   (be_cmd_opcode),
    .cmd_nsid     (be_cmd_nsid),
    .cmd_slba     (be_cmd_slba),
    .cmd_nlb      (be_cmd_nlb),
    .cmd_fua      (be_cmd_fua),
    .cmd_chunks   (be_cmd_chunks),
    .cmd_sqid     (be_cmd_sqid),
    .cmd_cid      (be_cmd_cid),
    .cmd_seq      (be_cmd_seq),
    .abort_valid  (be_abort_valid),
    .abort_ready  (be_abort_ready),
    .abort_kind   (be_abort_kind),
    .abort_sqid   (be_abort_sqid),
    .abort_cid    (be_abort_cid),
    .abort_seq    (be_abort_seq),
    .slot_valid   (be_slot_valid),
    .slot_ready   (be_slot_ready),
    .slot_ctx     (be_slot_ctx),
    .slot_chunk   (be_slot_chunk),
    .slot_addr    (be_slot_addr),
    .slot_err     (be_slot_err),
    .chunk_valid  (be_chunk_valid),
    .chunk_ready  (be_chunk_ready),
    .chunk_ctx    (be_chunk_ctx),
    .chunk_chunk  (be_chunk_chunk),
    .chunk_addr   (be_chunk_addr),
    .chunk_err    (be_chunk_err),
    .done_valid   (be_done_valid),
    .done_ready   (be_done_ready),
    .done_ctx     (be_done_ctx),
    .done_status  (be_done_status),
    .done_slots   (be_done_slots)
  );

  csh_axil_master u_axil (
    .clk        (clk),
    .rst_n_next (rst_n_next),
    .awvalid    (s_axil_awvalid),
    .awready    (s_axil_awready),
    .awaddr     (s_axil_awaddr),
    .wvalid     (s_axil_wvalid),
    .wready     (s_axil_wready),
    .wdata      (s_axil_wdata),
    .wstrb      (s_axil_wstrb),
    .bvalid     (s_axil_bvalid),
    .bready     (s_axil_bready),
    .bresp      (s_axil_bresp),
    .arvalid    (s_axil_arvalid),
    .arready    (s_axil_arready),
    .araddr     (s_axil_araddr),
    .rvalid     (s_axil_rvalid),
    .rready     (s_axil_rready),
    .rdata      (s_axil_rdata),
    .rresp      (s_axil_rresp)
  );

  csh_apb_master u_apb (
    .clk        (clk),
    .rst_n_next (rst_n_next),
    .psel       (apb_psel),
    .penable    (apb_penable),
    .pwrite     (apb_pwrite),
    .paddr      (apb_paddr),
    .pwdata     (apb_pwdata),
    .pready     (apb_pready),
    .prdata     (apb_prdata),
    .pslverr    (apb_pslverr)
  );

  csh_fw_model u_fw (
    .clk    (clk),
    .rst_n  (rst_n),
    .fw_irq (fw_irq)
  );

  csh_host_driver u_drv (
    .clk   (clk),
    .rst_n (rst_n)
  );

  // Stores shared between the models, created before any model runs
  csh_sparse_mem host_store  = new(8'h00);
  csh_sparse_mem buf_store   = new(8'h00);
  csh_sparse_mem flash_store = new(8'h00);
  csh_ref_model  u_ref       = new(host_store, flash_store);

  csh_top_tests     u_tests ();
  csh_read_tests    u_read_tests ();
  csh_corner_tests  u_corner_tests ();
  csh_feature_tests u_feature_tests ();
  csh_error_tests   u_error_tests ();
  csh_random_tests  u_random_tests ();
  csh_review_tests  u_review_tests ();
  csh_path_tests    u_path_tests ();
  csh_stop_tests    u_stop_tests ();
  csh_release_tests u_release_tests ();
  csh_abort_tests   u_abort_tests ();

  // --------------------------------------------------------------------------
  // Reset behaviour at the ports
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      if (m_axi_host_awvalid || m_axi_host_wvalid || m_axi_host_arvalid)
        tb_error("host AXI valid asserted while rst_n is low");
      if (m_axi_buf_awvalid || m_axi_buf_wvalid || m_axi_buf_arvalid)
        tb_error("buffer AXI valid asserted while rst_n is low");
      if (be_cmd_valid || be_abort_valid || be_chunk_valid)
        tb_error("back-end valid asserted while rst_n is low");
      if (s_axil_bvalid || s_axil_rvalid)
        tb_error("BAR0 response valid asserted while rst_n is low");
      if (m_axi_host_bready || m_axi_host_rready)
        tb_error($sformatf("host AXI ready asserted while rst_n is low (bready %0d, rready %0d)",
                           m_axi_host_bready, m_axi_host_rready));
      if (m_axi_buf_bready || m_axi_buf_rready)
        tb_error($sformatf("buffer AXI ready asserted while rst_n is low (bready %0d, rready %0d)",
                           m_axi_buf_bready, m_axi_buf_rready));
      if (s_axil_awready || s_axil_wready || s_axil_arready || apb_pready)
        tb_error($sformatf("BAR0 or APB ready asserted while rst_n is low (awready %0d, wready %0d, arready %0d, pready %0d)",
                           s_axil_awready, s_axil_wready, s_axil_arready, apb_pready));
      if (be_slot_ready || be_done_ready)
        tb_error($sformatf("back-end ready asserted while rst_n is low (slot %0d, done %0d)", be_slot_ready,
                           be_done_ready));
      if ((s_axil_awvalid && s_axil_awready) || (s_axil_wvalid && s_axil_wready) ||
          (s_axil_arvalid && s_axil_arready) || (apb_psel && apb_penable && apb_pready) ||
          (be_slot_valid && be_slot_ready) || (be_done_valid && be_done_ready))
        tb_error("a port accepted a transfer while rst_n is low");
    end
  end

  // --------------------------------------------------------------------------
  // Stops, abort slots and deletions
  // --------------------------------------------------------------------------
  `include "csh_apb_map.vh"

  localparam int unsigned ABT_SLOTS = 4;

  bit        bar_aw_seen;
  bit [13:0] bar_aw_addr;
  bit        bar_w_seen;
  bit [31:0] bar_w_data;
  bit [3:0]  bar_w_strb;
  bit [31:0] cc_value;
  bit        cc_shutdown;
  bit        qop_busy;

  // The stop takes the later of the AW and W handshakes of the CC write
  function automatic void observe_cc_write(bit [31:0] data, bit [3:0] strb);
    bit [31:0] value;
    bit        enable;
    bit [1:0]  shn;
    value = cc_value;
    for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
    enable = value[0];
    shn = value[15:14];
    if (cc_value[0] && !enable) u_ref.observe_stop();
    else if (cc_value[0] && !cc_shutdown && shn[1]) u_ref.observe_stop();
    if (!enable) cc_shutdown = 1'b0;
    else if (cc_value[0] && shn != 2'b00) cc_shutdown = 1'b1;
    cc_value = value;
  endfunction

  function automatic void observe_apb_write(bit [11:0] addr, bit [31:0] data);
    if (addr >= CSH_APB_ABT_BASE && addr < CSH_APB_ABT_BASE + 12'(ABT_SLOTS * CSH_APB_ABT_STRIDE)) begin
      int unsigned slot;
      int unsigned offset;
      slot = (addr - CSH_APB_ABT_BASE) / CSH_APB_ABT_STRIDE;
      offset = (addr - CSH_APB_ABT_BASE) % CSH_APB_ABT_STRIDE;
      case (offset)
        CSH_APB_ABT_ID:   u_ref.observe_abort_id(slot, data[CSH_APB_ABT_SQID_LSB+:CSH_APB_ABT_SQID_W],
                                                 data[CSH_APB_ABT_CID_LSB+:CSH_APB_ABT_CID_W]);
        CSH_APB_ABT_SEQ:  u_ref.observe_abort_seq(slot, data[CSH_APB_ABT_SEQ_LSB+:CSH_APB_ABT_SEQ_W]);
        CSH_APB_ABT_CTRL: u_ref.observe_abort_ctrl(slot, data[CSH_APB_ABT_ARM_LSB], data[CSH_APB_ABT_DISARM_LSB]);
        default: ;
      endcase
    end

    // A GO written while BUSY is set is ignored
    if (addr == CSH_APB_QOP_CTRL && data[CSH_APB_QOP_GO_LSB] && !qop_busy) begin
      int unsigned qid;
      qop_busy = 1'b1;
      qid = data[CSH_APB_QOP_QID_LSB+:CSH_APB_QOP_QID_W];
      if (data[CSH_APB_QOP_OP_LSB+:CSH_APB_QOP_OP_W] == CSH_APB_QOP_DELETE_SQ && qid >= 1 && qid < NUM_QUEUES)
        u_ref.observe_delete_sq(qid);
    end
  endfunction

  function automatic void reset_control_ports();
    bar_aw_seen = 1'b0;
    bar_w_seen = 1'b0;
    cc_value = '0;
    cc_shutdown = 1'b0;
    qop_busy = 1'b0;
    u_ref.observe_block_reset();
  endfunction

  function automatic void observe_control_ports();
    if (s_axil_awvalid && s_axil_awready) begin
      bar_aw_seen = 1'b1;
      bar_aw_addr = s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      bar_w_seen = 1'b1;
      bar_w_data = s_axil_wdata;
      bar_w_strb = s_axil_wstrb;
    end
    if (bar_aw_seen && bar_w_seen) begin
      if ({bar_aw_addr[13:2], 2'b00} == BAR_CC) observe_cc_write(bar_w_data, bar_w_strb);
      bar_aw_seen = 1'b0;
      bar_w_seen = 1'b0;
    end

    if (apb_psel && apb_penable && apb_pready) begin
      if (apb_pwrite) observe_apb_write({apb_paddr[11:2], 2'b00}, apb_pwdata);
      else if ({apb_paddr[11:2], 2'b00} == CSH_APB_QOP_STATUS && !apb_prdata[CSH_APB_QOP_BUSY_LSB])
        qop_busy = 1'b0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Burst starts, checkpoints and mark events
  // --------------------------------------------------------------------------
  // An AR held from the previous cycle is the same burst, so only the first
  // cycle of each request is a start.
  logic host_ar_held;
  logic buf_ar_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_ar_held <= 1'b0;
      buf_ar_held <= 1'b0;
      reset_control_ports();
    end else begin
      observe_control_ports();
      if (be_slot_valid && be_slot_ready) u_ref.observe_be_slot(be_slot_ctx, be_slot_addr);
      if (be_done_valid && be_done_ready) u_ref.observe_done_taken(be_done_ctx);
      if (be_chunk_valid && be_chunk_err) u_ref.observe_chunk_err(be_chunk_ctx);
      if (be_chunk_valid && be_chunk_ready) u_ref.observe_chunk_taken(be_chunk_ctx, be_chunk_addr);
      if (m_axi_host_arvalid && !host_ar_held) u_ref.observe_burst_start(1'b0, m_axi_host_araddr);
      if (m_axi_buf_arvalid && !buf_ar_held) u_ref.observe_burst_start(1'b1, 64'(m_axi_buf_araddr));
      host_ar_held <= m_axi_host_arvalid && !m_axi_host_arready;
      buf_ar_held <= m_axi_buf_arvalid && !m_axi_buf_arready;
    end
  end

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  longint unsigned watchdog_limit = 3000000;

  initial begin
    void'($value$plusargs("TIMEOUT=%d", watchdog_limit));
  end

  always @(posedge clk) begin
    if (cycle == watchdog_limit) begin
      $display("ERROR [%0d] watchdog: test did not finish within %0d cycles", cycle, watchdog_limit);
      u_tests.print_stats("watchdog");
      $finish;
    end
  end

  // --------------------------------------------------------------------------
  // Reset sequencing
  // --------------------------------------------------------------------------
  // Reset changes between edges to avoid a race with the clocked models
  task automatic begin_reset();
    @(negedge clk);
    rst_n_next = 1'b0;
    @(posedge clk);
  endtask

  task automatic end_reset();
    @(negedge clk);
    rst_n_next = 1'b1;
    @(posedge clk);
  endtask

  task automatic apply_reset(input int unsigned cycles);
    begin_reset();
    repeat (cycles) @(posedge clk);
    end_reset();
  endtask

  initial rst_n_next = 1'b0;

endmodule
