// ============================================================================
// csh_tb_binds.sv
// Port protocol checkers bound on csh_nvme
// ============================================================================

bind csh_nvme csh_axi_chk #(
  .ADDR_W           (64),
  .ID_W             (5),
  .DATA_W           (256),
  .MAX_LEN          (15),
  .MAX_READS        (32),
  .MAX_READS_PER_ID (32)
) u_host_axi_chk (
  .clk     (clk),
  .rst_n   (rst_n),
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

// The buffer port has one ID per direction, so the checker sees ID 0
bind csh_nvme csh_axi_chk #(
  .ADDR_W           (32),
  .ID_W             (1),
  .DATA_W           (256),
  .MAX_LEN          (15),
  .MAX_READS        (256),
  .MAX_READS_PER_ID (256)
) u_buf_axi_chk (
  .clk     (clk),
  .rst_n   (rst_n),
  .awvalid (m_axi_buf_awvalid),
  .awready (m_axi_buf_awready),
  .awid    (1'b0),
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
  .bid     (1'b0),
  .bresp   (m_axi_buf_bresp),
  .arvalid (m_axi_buf_arvalid),
  .arready (m_axi_buf_arready),
  .arid    (1'b0),
  .araddr  (m_axi_buf_araddr),
  .arlen   (m_axi_buf_arlen),
  .arsize  (m_axi_buf_arsize),
  .arburst (m_axi_buf_arburst),
  .rvalid  (m_axi_buf_rvalid),
  .rready  (m_axi_buf_rready),
  .rid     (1'b0),
  .rdata   (m_axi_buf_rdata),
  .rresp   (m_axi_buf_rresp),
  .rlast   (m_axi_buf_rlast)
);

bind csh_nvme csh_axil_chk #(
  .ADDR_W (14),
  .DATA_W (32)
) u_bar0_axil_chk (
  .clk     (clk),
  .rst_n   (rst_n),
  .awvalid (s_axil_awvalid),
  .awready (s_axil_awready),
  .awaddr  (s_axil_awaddr),
  .wvalid  (s_axil_wvalid),
  .wready  (s_axil_wready),
  .wdata   (s_axil_wdata),
  .wstrb   (s_axil_wstrb),
  .bvalid  (s_axil_bvalid),
  .bready  (s_axil_bready),
  .bresp   (s_axil_bresp),
  .arvalid (s_axil_arvalid),
  .arready (s_axil_arready),
  .araddr  (s_axil_araddr),
  .rvalid  (s_axil_rvalid),
  .rready  (s_axil_rready),
  .rdata   (s_axil_rdata),
  .rresp   (s_axil_rresp)
);

bind csh_nvme csh_apb_chk #(
  .ADDR_W (12),
  .DATA_W (32)
) u_fw_apb_chk (
  .clk     (clk),
  .rst_n   (rst_n),
  .psel    (apb_psel),
  .penable (apb_penable),
  .pwrite  (apb_pwrite),
  .paddr   (apb_paddr),
  .pwdata  (apb_pwdata),
  .pready  (apb_pready),
  .prdata  (apb_prdata),
  .pslverr (apb_pslverr)
);

// Running hash of the port traffic, compared between runs
bind csh_nvme csh_tb_portlog u_portlog (
  `include "dv/tb/csh_nvme_conn.vh"
);
