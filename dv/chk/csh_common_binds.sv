// ============================================================================
// csh_common_binds.sv
// Checker binds for the common blocks
// ============================================================================

bind csh_fifo csh_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_csh_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .fifo_count(fifo_count)
);

bind csh_skid csh_skid_chk #(
    .WIDTH(WIDTH)
) u_csh_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);

bind csh_rr_arb csh_rr_arb_chk #(
    .NUM(NUM)
) u_csh_rr_arb_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .arb_req   (arb_req),
    .arb_grant (arb_grant),
    .arb_accept(arb_accept)
);

bind csh_ram_sp csh_ram_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_csh_ram_chk (
    .clk    (clk),
    .rd_en  (ram_ce && !ram_we),
    .rd_addr(ram_addr),
    .wr_en  (ram_ce && ram_we),
    .wr_addr(ram_addr)
);

bind csh_ram_1r1w csh_ram_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_csh_ram_chk (
    .clk    (clk),
    .rd_en  (ram_ren),
    .rd_addr(ram_raddr),
    .wr_en  (ram_wen),
    .wr_addr(ram_waddr)
);
