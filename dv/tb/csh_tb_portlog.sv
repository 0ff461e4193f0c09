// ============================================================================
// csh_tb_portlog.sv
// Running hash of every handshake at the csh_nvme ports
// ============================================================================

`timescale 1ns / 1ps

module csh_tb_portlog (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic [13:0]  s_axil_awaddr,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
    input logic [31:0]  s_axil_wdata,
    input logic [3:0]   s_axil_wstrb,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic [1:0]   s_axil_bresp,
    input logic         s_axil_arvalid,
    input logic         s_axil_arready,
    input logic [13:0]  s_axil_araddr,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic [31:0]  s_axil_rdata,
    input logic [1:0]   s_axil_rresp,
    input logic         m_axi_host_awvalid,
    input logic         m_axi_host_awready,
    input logic [4:0]   m_axi_host_awid,
    input logic [63:0]  m_axi_host_awaddr,
    input logic [7:0]   m_axi_host_awlen,
    input logic [2:0]   m_axi_host_awsize,
    input logic [1:0]   m_axi_host_awburst,
    input logic         m_axi_host_wvalid,
    input logic         m_axi_host_wready,
    input logic [255:0] m_axi_host_wdata,
    input logic [31:0]  m_axi_host_wstrb,
    input logic         m_axi_host_wlast,
    input logic         m_axi_host_bvalid,
    input logic         m_axi_host_bready,
    input logic [4:0]   m_axi_host_bid,
    input logic [1:0]   m_axi_host_bresp,
    input logic         m_axi_host_arvalid,
    input logic         m_axi_host_arready,
    input logic [4:0]   m_axi_host_arid,
    input logic [63:0]  m_axi_host_araddr,
    input logic [7:0]   m_axi_host_arlen,
    input logic [2:0]   m_axi_host_arsize,
    input logic [1:0]   m_axi_host_arburst,
    input logic         m_axi_host_rvalid,
    input logic         m_axi_host_rready,
    input logic [4:0]   m_axi_host_rid,
    input logic [255:0] m_axi_host_rdata,
    input logic [1:0]   m_axi_host_rresp,
    input logic         m_axi_host_rlast,
    input logic         m_axi_buf_awvalid,
    input logic         m_axi_buf_awready,
    input logic [31:0]  m_axi_buf_awaddr,
    input logic [7:0]   m_axi_buf_awlen,
    input logic [2:0]   m_axi_buf_awsize,
    input logic [1:0]   m_axi_buf_awburst,
    input logic         m_axi_buf_wvalid,
    input logic         m_axi_buf_wready,
    input logic [255:0] m_axi_buf_wdata,
    input logic [31:0]  m_axi_buf_wstrb,
    input logic         m_axi_buf_wlast,
    input logic         m_axi_buf_bvalid,
    input logic         m_axi_buf_bready,
    input logic [1:0]   m_axi_buf_bresp,
    input logic         m_axi_buf_arvalid,
    input logic         m_axi_buf_arready,
    input logic [31:0]  m_axi_buf_araddr,
    input logic [7:0]   m_axi_buf_arlen,
    input logic [2:0]   m_axi_buf_arsize,
    input logic [1:0]   m_axi_buf_arburst,
    input logic         m_axi_buf_rvalid,
    input logic         m_axi_buf_rready,
    input logic [255:0] m_axi_buf_rdata,
    input logic [1:0]   m_axi_buf_rresp,
    input logic         m_axi_buf_rlast,
    input logic         apb_psel,
    input logic         apb_penable,
    input logic         apb_pwrite,
    input logic [11:0]  apb_paddr,
    input logic [31:0]  apb_pwdata,
    input logic         apb_pready,
    input logic [31:0]  apb_prdata,
    input logic         apb_pslverr,
    input logic         be_cmd_valid,
    input logic         be_cmd_ready,
    input logic [7:0]   be_cmd_ctx,
    input logic [7:0]   be_cmd_opcode,
    input logic [31:0]  be_cmd_nsid,
    input logic [63:0]  be_cmd_slba,
    input logic [15:0]  be_cmd_nlb,
    input logic         be_cmd_fua,
    input logic [6:0]   be_cmd_chunks,
    input logic [5:0]   be_cmd_sqid,
    input logic [15:0]  be_cmd_cid,
    input logic [15:0]  be_cmd_seq,
    input logic         be_abort_valid,
    input logic         be_abort_ready,
    input logic [1:0]   be_abort_kind,
    input logic [5:0]   be_abort_sqid,
    input logic [15:0]  be_abort_cid,
    input logic [15:0]  be_abort_seq,
    input logic         be_slot_valid,
    input logic         be_slot_ready,
    input logic [7:0]   be_slot_ctx,
    input logic [5:0]   be_slot_chunk,
    input logic [31:0]  be_slot_addr,
    input logic         be_slot_err,
    input logic         be_chunk_valid,
    input logic         be_chunk_ready,
    input logic [7:0]   be_chunk_ctx,
    input logic [5:0]   be_chunk_chunk,
    input logic [31:0]  be_chunk_addr,
    input logic         be_chunk_err,
    input logic         be_done_valid,
    input logic         be_done_ready,
    input logic [7:0]   be_done_ctx,
    input logic [14:0]  be_done_status,
    input logic [6:0]   be_done_slots,
    input logic         msix_enable,
    input logic         msix_fn_mask,
    input logic         fw_irq
);
  import csh_tb_pkg::*;

  // --------------------------------------------------------------------------
  // Port codes
  // --------------------------------------------------------------------------
  localparam bit [7:0] PORT_AXIL_AW = 8'h01;
  localparam bit [7:0] PORT_AXIL_W  = 8'h02;
  localparam bit [7:0] PORT_AXIL_B  = 8'h03;
  localparam bit [7:0] PORT_AXIL_AR = 8'h04;
  localparam bit [7:0] PORT_AXIL_R  = 8'h05;
  localparam bit [7:0] PORT_HOST_AW = 8'h11;
  localparam bit [7:0] PORT_HOST_W  = 8'h12;
  localparam bit [7:0] PORT_HOST_B  = 8'h13;
  localparam bit [7:0] PORT_HOST_AR = 8'h14;
  localparam bit [7:0] PORT_HOST_R  = 8'h15;
  localparam bit [7:0] PORT_BUF_AW  = 8'h21;
  localparam bit [7:0] PORT_BUF_W   = 8'h22;
  localparam bit [7:0] PORT_BUF_B   = 8'h23;
  localparam bit [7:0] PORT_BUF_AR  = 8'h24;
  localparam bit [7:0] PORT_BUF_R   = 8'h25;
  localparam bit [7:0] PORT_APB     = 8'h31;
  localparam bit [7:0] PORT_BE_CMD  = 8'h41;
  localparam bit [7:0] PORT_BE_ABT  = 8'h42;
  localparam bit [7:0] PORT_BE_SLOT = 8'h43;
  localparam bit [7:0] PORT_BE_CHNK = 8'h44;
  localparam bit [7:0] PORT_BE_DONE = 8'h45;
  localparam bit [7:0] PORT_LEVELS  = 8'h51;

  localparam int          PAYLOAD_WORDS = 5;
  localparam bit [63:0]   HASH_INIT     = 64'hCBF2_9CE4_8422_2325;
  localparam bit [63:0]   HASH_PRIME    = 64'h0000_0100_0000_01B3;

  bit [63:0]       hash = HASH_INIT;
  longint unsigned tick = 0;
  bit [3:0]        levels_q = 4'b0;
  bit              trace;

  // +PORTLOG_TRACE lists every folded handshake
  initial trace = $test$plusargs("PORTLOG_TRACE");

  // --------------------------------------------------------------------------
  // Hash
  // --------------------------------------------------------------------------
  function automatic bit [63:0] mix(input bit [63:0] state, input bit [63:0] word);
    bit [63:0] next;
    next = (state ^ word) * HASH_PRIME;
    return next ^ (next >> 29);
  endfunction

  // Bytes whose strobe is low carry no data
  function automatic bit [255:0] strobed(input bit [255:0] data, input bit [31:0] strb);
    for (int i = 0; i < 32; i++) if (!strb[i]) data[8*i+:8] = 8'h0;
    return data;
  endfunction

  function automatic void fold(input bit [7:0] port, input bit [64*PAYLOAD_WORDS-1:0] payload);
    hash = mix(hash, {tick[55:0], port});
    for (int i = 0; i < PAYLOAD_WORDS; i++) hash = mix(hash, payload[64*i+:64]);
    if (trace) $display("TRACE %0d %02h %080h", tick, port, payload);
  endfunction

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  // The block reads the ports before the clock edge updates them, so the
  // values are those the design sampled. Read data on an APB write is not
  // defined by the protocol and is left out.
  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) fold(PORT_AXIL_AW, 320'(s_axil_awaddr));
    if (s_axil_wvalid && s_axil_wready)
      fold(PORT_AXIL_W, 320'({s_axil_wstrb, strobed(256'(s_axil_wdata), 32'(s_axil_wstrb))}));
    if (s_axil_bvalid && s_axil_bready) fold(PORT_AXIL_B, 320'(s_axil_bresp));
    if (s_axil_arvalid && s_axil_arready) fold(PORT_AXIL_AR, 320'(s_axil_araddr));
    if (s_axil_rvalid && s_axil_rready) fold(PORT_AXIL_R, 320'({s_axil_rresp, s_axil_rdata}));

    if (m_axi_host_awvalid && m_axi_host_awready)
      fold(PORT_HOST_AW, 320'({m_axi_host_awburst, m_axi_host_awsize, m_axi_host_awlen, m_axi_host_awid,
                               m_axi_host_awaddr}));
    if (m_axi_host_wvalid && m_axi_host_wready)
      fold(PORT_HOST_W, 320'({m_axi_host_wlast, m_axi_host_wstrb, strobed(m_axi_host_wdata, m_axi_host_wstrb)}));
    if (m_axi_host_bvalid && m_axi_host_bready) fold(PORT_HOST_B, 320'({m_axi_host_bresp, m_axi_host_bid}));
    if (m_axi_host_arvalid && m_axi_host_arready)
      fold(PORT_HOST_AR, 320'({m_axi_host_arburst, m_axi_host_arsize, m_axi_host_arlen, m_axi_host_arid,
                               m_axi_host_araddr}));
    if (m_axi_host_rvalid && m_axi_host_rready)
      fold(PORT_HOST_R, 320'({m_axi_host_rlast, m_axi_host_rresp, m_axi_host_rid, m_axi_host_rdata}));

    if (m_axi_buf_awvalid && m_axi_buf_awready)
      fold(PORT_BUF_AW, 320'({m_axi_buf_awburst, m_axi_buf_awsize, m_axi_buf_awlen, m_axi_buf_awaddr}));
    if (m_axi_buf_wvalid && m_axi_buf_wready)
      fold(PORT_BUF_W, 320'({m_axi_buf_wlast, m_axi_buf_wstrb, strobed(m_axi_buf_wdata, m_axi_buf_wstrb)}));
    if (m_axi_buf_bvalid && m_axi_buf_bready) fold(PORT_BUF_B, 320'(m_axi_buf_bresp));
    if (m_axi_buf_arvalid && m_axi_buf_arready)
      fold(PORT_BUF_AR, 320'({m_axi_buf_arburst, m_axi_buf_arsize, m_axi_buf_arlen, m_axi_buf_araddr}));
    if (m_axi_buf_rvalid && m_axi_buf_rready)
      fold(PORT_BUF_R, 320'({m_axi_buf_rlast, m_axi_buf_rresp, m_axi_buf_rdata}));

    if (apb_psel && apb_penable && apb_pready)
      fold(PORT_APB, 320'({apb_pslverr, apb_pwrite ? 32'h0 : apb_prdata, apb_pwdata, apb_paddr, apb_pwrite}));

    if (be_cmd_valid && be_cmd_ready)
      fold(PORT_BE_CMD, 320'({be_cmd_seq, be_cmd_cid, be_cmd_sqid, be_cmd_chunks, be_cmd_fua, be_cmd_nlb,
                              be_cmd_slba, be_cmd_nsid, be_cmd_opcode, be_cmd_ctx}));
    if (be_abort_valid && be_abort_ready)
      fold(PORT_BE_ABT, 320'({be_abort_seq, be_abort_cid, be_abort_sqid, be_abort_kind}));
    if (be_slot_valid && be_slot_ready)
      fold(PORT_BE_SLOT, 320'({be_slot_err, be_slot_addr, be_slot_chunk, be_slot_ctx}));
    if (be_chunk_valid && be_chunk_ready)
      fold(PORT_BE_CHNK, 320'({be_chunk_err, be_chunk_addr, be_chunk_chunk, be_chunk_ctx}));
    if (be_done_valid && be_done_ready)
      fold(PORT_BE_DONE, 320'({be_done_slots, be_done_status, be_done_ctx}));

    // Reset, MSI-X inputs and the firmware interrupt count on each edge
    if ({rst_n, msix_enable, msix_fn_mask, fw_irq} != levels_q)
      fold(PORT_LEVELS, 320'({rst_n, msix_enable, msix_fn_mask, fw_irq}));
    levels_q <= {rst_n, msix_enable, msix_fn_mask, fw_irq};

    tick <= tick + 1;
  end

  final $display("PORTLOG %016h cycles %0d", hash, cycle);

endmodule
