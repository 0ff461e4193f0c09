// ============================================================================
// tb_csh_irq.sv
// Interrupt unit testbench
// ============================================================================

module tb_csh_irq;

`include "csh_params.vh"
`include "csh_msg.vh"

  localparam int NQ       = 33;
  localparam int NV       = 33;
  localparam int QLAT     = 2;
  localparam int SLACK    = 16;
  localparam int SWEEP    = 33;
  localparam int NTF_DEPTH = 8;

  localparam logic [12:0] PBA0     = 13'h1000;
  localparam logic [12:0] PBA1     = 13'h1004;

  localparam int DW_LO    = 0;
  localparam int DW_HI    = 1;
  localparam int DW_DATA  = 2;
  localparam int DW_VCTRL = 3;

  // ----------------------------------------------------------------------------
  // Clock, reset and DUT
  // ----------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  logic         msix_enable;
  logic         msix_fn_mask;
  logic         regs_msix_valid;
  logic         regs_msix_write;
  logic [12:0]  regs_msix_addr;
  logic [31:0]  regs_msix_wdata;
  logic [3:0]   regs_msix_wstrb;
  logic         fw_msixrd_valid;
  logic [12:0]  fw_msixrd_addr;
  logic         irq_qrd_ready;
  logic         qctx_irq_rd_valid;
  logic [255:0] qctx_rd_row;
  logic         qctx_evt_valid;
  logic [2:0]   qctx_evt_op;
  logic [5:0]   qctx_evt_qid;
  logic         cpl_irq_valid;
  logic [5:0]   cpl_irq_cqid;
  logic         cpl_cqe_valid;
  logic         cpl_cqe_ready;
  logic         irq_token_ready;
  logic         dma_lookup_valid;
  logic [5:0]   dma_lookup_vector;
  logic [15:0]  fw_agg_tick;

  logic         regs_msix_ready;
  logic         irq_msix_rsp_valid;
  logic [31:0]  irq_msix_rsp_rdata;
  logic         fw_msixrd_ready;
  logic         irq_msixrd_valid;
  logic [31:0]  irq_msixrd_rdata;
  logic         irq_qrd_valid;
  logic [5:0]   irq_qrd_qid;
  logic         cpl_irq_ready;
  logic         irq_token_valid;
  logic [5:0]   irq_token_vector;
  logic         irq_lookup_valid;
  logic         irq_lookup_send;
  logic [63:0]  irq_lookup_addr;
  logic [31:0]  irq_lookup_data;

  csh_irq #(
      .NUM_QUEUES(NQ),
      .NUM_CTX   (256)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .msix_enable       (msix_enable),
      .msix_fn_mask      (msix_fn_mask),
      .regs_msix_ready   (regs_msix_ready),
      .irq_msix_rsp_valid(irq_msix_rsp_valid),
      .irq_msix_rsp_rdata(irq_msix_rsp_rdata),
      .fw_msixrd_ready   (fw_msixrd_ready),
      .irq_msixrd_valid  (irq_msixrd_valid),
      .irq_msixrd_rdata  (irq_msixrd_rdata),
      .irq_qrd_valid     (irq_qrd_valid),
      .irq_qrd_qid       (irq_qrd_qid),
      .cpl_irq_ready     (cpl_irq_ready),
      .irq_token_valid   (irq_token_valid),
      .irq_token_vector  (irq_token_vector),
      .irq_lookup_valid  (irq_lookup_valid),
      .irq_lookup_send   (irq_lookup_send),
      .irq_lookup_addr   (irq_lookup_addr),
      .irq_lookup_data   (irq_lookup_data),
      .regs_msix_valid   (regs_msix_valid),
      .regs_msix_write   (regs_msix_write),
      .regs_msix_addr    (regs_msix_addr),
      .regs_msix_wdata   (regs_msix_wdata),
      .regs_msix_wstrb   (regs_msix_wstrb),
      .fw_msixrd_valid   (fw_msixrd_valid),
      .fw_msixrd_addr    (fw_msixrd_addr),
      .irq_qrd_ready     (irq_qrd_ready),
      .qctx_irq_rd_valid (qctx_irq_rd_valid),
      .qctx_rd_row       (qctx_rd_row),
      .qctx_evt_valid    (qctx_evt_valid),
      .qctx_evt_op       (qctx_evt_op),
      .qctx_evt_qid      (qctx_evt_qid),
      .cpl_irq_valid     (cpl_irq_valid),
      .cpl_irq_cqid      (cpl_irq_cqid),
      .cpl_cqe_valid     (cpl_cqe_valid),
      .cpl_cqe_ready     (cpl_cqe_ready),
      .irq_token_ready   (irq_token_ready),
      .dma_lookup_valid  (dma_lookup_valid),
      .dma_lookup_vector (dma_lookup_vector),
      .fw_agg_tick       (fw_agg_tick)
  );

  // ----------------------------------------------------------------------------
  // Test state
  // ----------------------------------------------------------------------------
  string   test_name;
  int      errors;
  longint  cyc;

  // Queue attribute rows
  int      row_iv   [NQ];
  bit      row_ien  [NQ];
  int      row_thr  [NQ];
  int      row_time [NQ];
  bit      row_cd   [NQ];

  // MSI-X model
  logic [31:0] tbl_lo   [NV];
  logic [31:0] tbl_hi   [NV];
  logic [31:0] tbl_data [NV];
  bit          mdl_mask [NV];
  bit          mdl_pba  [NV];
  bit          mdl_fn_prev;

  // Observed traffic
  int      tok_count   [NV];
  longint  tok_last    [NV];
  int      notify_count[NQ];
  longint  notify_last [NQ];
  longint  notify_first[NQ];
  int      send_count  [NV];
  int      hold_count  [NV];
  int      drop_count  [NV];
  int      lookups_open;

  // Model controls
  int      tok_ready_pct;
  int      qrd_ready_pct;
  bit      lookup_on;

  // CQ entries waiting for the host write queue, and the notification FIFO
  // that each entry enters as it is queued
  int      entry_wait[$];
  int      ntf_fifo[$];
  longint  ntf_asked;
  longint  ntf_taken;
  bit      token_turn;

  // Row reads in flight and lookups waiting
  int      qrd_q_qid [$];
  longint  qrd_q_due [$];
  int      lk_wait [$];

  // Expected lookup answers, decided at the cycle the unit samples
  bit      lk_pend_s0;
  int      lk_vec_s0;
  bit      lk_exp_valid;
  bit      lk_exp_send;
  int      lk_exp_vec;

  // BAR0 handshakes
  bit          bar0_taken;
  int          bar0_rsp_seen;
  logic [31:0] bar0_rsp_data;

  // Entries decided in the cycle their own CQ's deadline is checked, counted
  // only to show that the stimulus reaches that case
  int          sweep_meets;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_agg.irq_sweep_valid_s1 && u_dut.u_agg.irq_sweep_hit_s1) begin
      sweep_meets++;
    end
  end

  function automatic void fail(string why);
    errors++;
    if (errors <= 10) begin
      $display("ERROR %0s: %0s (cycle %0d)", test_name, why, cyc);
    end
  endfunction

  function automatic int urand(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic logic [255:0] make_row(int q);
    logic [255:0] row;
    row = {8{$urandom}};
    row[CSH_QROW_CQ_IV_LSB+:CSH_IV_W]                = row_iv[q][CSH_IV_W-1:0];
    row[CSH_QROW_CQ_IEN_BIT]                         = row_ien[q];
    row[CSH_QROW_CQ_THR_LSB+:CSH_QROW_CQ_THR_W]      = row_thr[q][7:0];
    row[CSH_QROW_CQ_TIME_LSB+:CSH_QROW_CQ_TIME_W]    = row_time[q][7:0];
    row[CSH_QROW_CQ_CD_BIT]                          = row_cd[q];
    return row;
  endfunction

  task automatic clear_observed();
    for (int v = 0; v < NV; v++) begin
      tok_count[v]  = 0;
      tok_last[v]   = -1;
      send_count[v] = 0;
      hold_count[v] = 0;
      drop_count[v] = 0;
    end
    for (int q = 0; q < NQ; q++) begin
      notify_count[q] = 0;
      notify_last[q]  = -1;
      notify_first[q] = -1;
    end
  endtask

  // ----------------------------------------------------------------------------
  // Monitors, sampled at the clock edge
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qrd_q_qid.delete();
      qrd_q_due.delete();
      lk_wait.delete();
      entry_wait.delete();
      ntf_fifo.delete();
      ntf_taken = ntf_asked;
      lk_pend_s0   <= 1'b0;
      lk_exp_valid <= 1'b0;
      lookups_open = 0;
      mdl_fn_prev  = 1'b0;
      for (int v = 0; v < NV; v++) begin
        mdl_mask[v] = 1'b1;
        mdl_pba[v]  = 1'b0;
      end
    end else begin
      cyc++;

      // lookup answer against the decision of the previous cycle
      if (irq_lookup_valid !== lk_exp_valid) begin
        fail($sformatf("lookup answer valid %0b, expected %0b", irq_lookup_valid, lk_exp_valid));
      end else if (irq_lookup_valid) begin
        lookups_open--;
        if (irq_lookup_send !== lk_exp_send) begin
          fail($sformatf("vector %0d send %0b, expected %0b", lk_exp_vec, irq_lookup_send,
                         lk_exp_send));
        end else if (lk_exp_send) begin
          send_count[lk_exp_vec]++;
          if (irq_lookup_addr !== {tbl_hi[lk_exp_vec], tbl_lo[lk_exp_vec] & 32'hFFFF_FFFC} ||
              irq_lookup_data !== tbl_data[lk_exp_vec]) begin
            fail($sformatf("vector %0d message address or data wrong", lk_exp_vec));
          end
        end
      end

      // decision in the cycle after the request, before any mask write lands
      lk_exp_valid <= lk_pend_s0;
      if (lk_pend_s0) begin
        lk_exp_vec <= lk_vec_s0;
        if (!msix_enable) begin
          lk_exp_send <= 1'b0;
          drop_count[lk_vec_s0]++;
        end else if (mdl_mask[lk_vec_s0] || msix_fn_mask) begin
          lk_exp_send <= 1'b0;
          hold_count[lk_vec_s0]++;
          mdl_pba[lk_vec_s0] = 1'b1;
        end else begin
          lk_exp_send <= 1'b1;
          mdl_pba[lk_vec_s0] = 1'b0;
        end
      end
      lk_pend_s0 <= dma_lookup_valid;
      lk_vec_s0  <= int'(dma_lookup_vector);

      // BAR0
      if (regs_msix_valid && regs_msix_ready) begin
        bar0_taken = 1'b1;
        if (regs_msix_write && regs_msix_wstrb == 4'hF && !regs_msix_addr[12] &&
            int'(regs_msix_addr[11:4]) < NV) begin
          case (int'(regs_msix_addr[3:2]))
            DW_LO:   tbl_lo[regs_msix_addr[9:4]]   = regs_msix_wdata;
            DW_HI:   tbl_hi[regs_msix_addr[9:4]]   = regs_msix_wdata;
            DW_DATA: tbl_data[regs_msix_addr[9:4]] = regs_msix_wdata;
            default: mdl_mask[regs_msix_addr[9:4]] = regs_msix_wdata[0];
          endcase
        end
      end
      if (irq_msix_rsp_valid) begin
        bar0_rsp_seen++;
        bar0_rsp_data = irq_msix_rsp_rdata;
      end

      // notifications, row reads, tokens
      if (cpl_irq_valid && cpl_irq_ready) begin
        void'(ntf_fifo.pop_front());
        ntf_taken++;
        notify_count[cpl_irq_cqid]++;
        notify_last[cpl_irq_cqid] = cyc;
        if (notify_first[cpl_irq_cqid] < 0) begin
          notify_first[cpl_irq_cqid] = cyc;
        end
      end
      if (cpl_cqe_valid && cpl_cqe_ready) begin
        ntf_fifo.push_back(entry_wait.pop_front());
      end
      if (irq_qrd_valid && irq_qrd_ready) begin
        qrd_q_qid.push_back(int'(irq_qrd_qid));
        qrd_q_due.push_back(cyc + longint'(QLAT) - 1);
      end
      if (irq_token_valid && irq_token_ready) begin
        tok_count[irq_token_vector]++;
        tok_last[irq_token_vector] = cyc;
        lk_wait.push_back(int'(irq_token_vector));
      end
      mdl_fn_prev = msix_fn_mask;
    end
  end

  // ----------------------------------------------------------------------------
  // Environment models, driven between edges
  // ----------------------------------------------------------------------------
  always @(negedge clk) begin
    if (!rst_n) begin
      qctx_irq_rd_valid <= 1'b0;
      irq_qrd_ready     <= 1'b0;
      irq_token_ready   <= 1'b0;
      dma_lookup_valid  <= 1'b0;
      cpl_cqe_valid     <= 1'b0;
      cpl_cqe_ready     <= 1'b0;
      cpl_irq_valid     <= 1'b0;
      token_turn = 1'b0;
    end else begin
      bit token_open;
      bit entry_go;
      irq_qrd_ready <= (urand(1, 100) <= qrd_ready_pct);

      // CQ entries and tokens share the host write queue, one a cycle, and
      // take turns while both wait
      token_open = (urand(1, 100) <= tok_ready_pct);
      entry_go = entry_wait.size() > 0 && ntf_fifo.size() < NTF_DEPTH &&
                 !(irq_token_valid && token_open && token_turn);
      if (irq_token_valid && entry_go) token_turn = 1'b1;
      else if (irq_token_valid && token_open) token_turn = 1'b0;
      irq_token_ready <= token_open && !entry_go;
      cpl_cqe_valid   <= entry_go;
      cpl_cqe_ready   <= entry_go;
      cpl_irq_valid   <= ntf_fifo.size() > 0;
      cpl_irq_cqid    <= (ntf_fifo.size() > 0) ? 6'(ntf_fifo[0]) : 6'(0);

      if (qrd_q_due.size() > 0 && qrd_q_due[0] <= cyc) begin
        qctx_irq_rd_valid <= 1'b1;
        qctx_rd_row       <= make_row(qrd_q_qid[0]);
        void'(qrd_q_qid.pop_front());
        void'(qrd_q_due.pop_front());
      end else begin
        qctx_irq_rd_valid <= 1'b0;
        qctx_rd_row       <= {8{$urandom}};
      end

      if (lookup_on && lk_wait.size() > 0 && !dma_lookup_valid && urand(0, 3) != 0) begin
        dma_lookup_valid  <= 1'b1;
        dma_lookup_vector <= 6'(lk_wait.pop_front());
        lookups_open++;
      end else begin
        dma_lookup_valid <= 1'b0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Driver tasks
  // ----------------------------------------------------------------------------
  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic bar0_access(bit write, logic [12:0] addr, logic [31:0] wdata, logic [3:0] strb,
                             output logic [31:0] rdata, input bit now = 1'b0);
    int seen;
    if (!now) @(negedge clk);
    seen            = bar0_rsp_seen;
    bar0_taken      = 1'b0;
    regs_msix_valid = 1'b1;
    regs_msix_write = write;
    regs_msix_addr  = addr;
    regs_msix_wdata = wdata;
    regs_msix_wstrb = strb;
    do @(negedge clk); while (!bar0_taken);
    regs_msix_valid = 1'b0;
    regs_msix_wdata = $urandom;
    while (bar0_rsp_seen == seen) @(negedge clk);
    rdata = bar0_rsp_data;
  endtask

  task automatic bar0_write(logic [12:0] addr, logic [31:0] wdata, logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bar0_access(1'b1, addr, wdata, strb, unused);
  endtask

  task automatic bar0_expect(logic [12:0] addr, logic [31:0] expected, string what);
    logic [31:0] rdata;
    bar0_access(1'b0, addr, 32'h0, 4'h0, rdata);
    if (rdata !== expected) begin
      fail($sformatf("%0s: read %03h gave %08h, expected %08h", what, addr, rdata, expected));
    end
  endtask

  function automatic logic [12:0] entry_addr(int v, int dw);
    return 13'(v * 16 + dw * 4);
  endfunction

  function automatic logic [31:0] pba_word(int w);
    logic [63:0] bits;
    bits = '0;
    for (int v = 0; v < NV; v++) bits[v] = mdl_pba[v];
    return w == 0 ? bits[31:0] : bits[63:32];
  endfunction

  // Queues one CQ entry for writing, without waiting for its notification
  task automatic queue_entry(int q);
    entry_wait.push_back(q);
    ntf_asked++;
  endtask

  task automatic wait_notified();
    while (ntf_taken < ntf_asked && rst_n) @(negedge clk);
  endtask

  task automatic notify(int q);
    @(negedge clk);
    if (!rst_n) return;
    queue_entry(q);
    wait_notified();
  endtask

  // Entries are queued one a cycle, so their notifications can be back to back
  task automatic notify_burst(int q, int n);
    @(negedge clk);
    if (!rst_n) return;
    repeat (n) queue_entry(q);
    wait_notified();
  endtask

  task automatic event_op(logic [2:0] op, int q);
    @(negedge clk);
    qctx_evt_valid = 1'b1;
    qctx_evt_op    = op;
    qctx_evt_qid   = 6'(q);
    @(negedge clk);
    qctx_evt_valid = 1'b0;
  endtask

  task automatic set_row(int q, int iv, bit ien, int thr, int time_units, bit cd);
    row_iv[q]   = iv;
    row_ien[q]  = ien;
    row_thr[q]  = thr;
    row_time[q] = time_units;
    row_cd[q]   = cd;
  endtask

  task automatic program_table();
    for (int v = 0; v < NV; v++) begin
      bar0_write(entry_addr(v, DW_LO), $urandom);
      bar0_write(entry_addr(v, DW_HI), $urandom);
      bar0_write(entry_addr(v, DW_DATA), $urandom);
    end
  endtask

  task automatic unmask_all();
    for (int v = 0; v < NV; v++) bar0_write(entry_addr(v, DW_VCTRL), 32'h0);
  endtask

  task automatic drain(int n = 60);
    idle(n);
    while (lk_wait.size() > 0 || lookups_open > 0 || irq_token_valid) idle(1);
  endtask

  task automatic expect_tokens(int v, int n, string what);
    if (tok_count[v] != n) begin
      fail($sformatf("%0s: vector %0d got %0d messages, expected %0d", what, v, tok_count[v], n));
    end
  endtask

  task automatic apply_reset();
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    regs_msix_valid = 1'b0;
    qctx_evt_valid  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ----------------------------------------------------------------------------
  // Tests
  // ----------------------------------------------------------------------------
  task automatic test_table();
    logic [31:0] keep;
    program_table();
    for (int v = 0; v < NV; v++) begin
      bar0_expect(entry_addr(v, DW_LO), tbl_lo[v] & 32'hFFFF_FFFC, "address low");
      bar0_expect(entry_addr(v, DW_HI), tbl_hi[v], "address high");
      bar0_expect(entry_addr(v, DW_DATA), tbl_data[v], "data");
      bar0_expect(entry_addr(v, DW_VCTRL), 32'h1, "vector control after reset");
    end

    bar0_write(entry_addr(7, DW_VCTRL), 32'hFFFF_FFFE);
    bar0_expect(entry_addr(7, DW_VCTRL), 32'h0, "vector control cleared");
    bar0_write(entry_addr(7, DW_VCTRL), 32'hFFFF_FFFF);
    bar0_expect(entry_addr(7, DW_VCTRL), 32'h1, "vector control reserved bits");

    keep = tbl_lo[3];
    bar0_write(entry_addr(3, DW_LO), 32'h1234_5678, 4'b0111);
    bar0_expect(entry_addr(3, DW_LO), keep & 32'hFFFF_FFFC, "partial strobe write");
    bar0_write(entry_addr(4, DW_VCTRL), 32'h0, 4'b1110);
    bar0_expect(entry_addr(4, DW_VCTRL), 32'h1, "partial strobe mask write");

    bar0_write(13'h0210, 32'hFFFF_FFFF);
    bar0_expect(13'h0210, 32'h0, "unmapped after table");
    bar0_expect(13'h0FFC, 32'h0, "unmapped below PBA");
    bar0_write(PBA0, 32'hFFFF_FFFF);
    bar0_expect(PBA0, 32'h0, "PBA is read only");
    bar0_expect(PBA1, 32'h0, "PBA upper");
    bar0_expect(13'h1008, 32'h0, "beyond PBA");
    bar0_expect(13'h1FFC, 32'h0, "end of window");

    // reads competing with lookups for the table port
    msix_enable = 1'b1;
    unmask_all();
    for (int i = 0; i < 40; i++) lk_wait.push_back(urand(0, NV - 1));
    lookup_on = 1'b1;
    for (int i = 0; i < 40; i++) begin
      int v = urand(0, NV - 1);
      bar0_expect(entry_addr(v, DW_DATA), tbl_data[v], "data read during lookups");
    end
    drain();
  endtask

  task automatic test_mask();
    program_table();
    msix_enable = 1'b1;
    lookup_on   = 1'b1;
    set_row(3, 5, 1'b1, 3, 9, 1'b1);

    // masked at reset, so the message becomes pending
    notify(3);
    drain();
    expect_tokens(5, 1, "masked vector");
    if (hold_count[5] != 1 || send_count[5] != 0) fail("masked lookup was not held");
    bar0_expect(PBA0, 32'h0000_0020, "pending bit of vector 5");

    // unmasking sends it
    bar0_write(entry_addr(5, DW_VCTRL), 32'h0);
    drain();
    expect_tokens(5, 2, "unmask resend");
    if (send_count[5] != 1) fail("unmask did not send the pending message");
    bar0_expect(PBA0, 32'h0, "pending bit cleared by the send");

    // unmasking a vector without a pending bit sends nothing
    bar0_write(entry_addr(6, DW_VCTRL), 32'h0);
    drain();
    expect_tokens(6, 0, "unmask without pending");

    // function mask
    msix_fn_mask = 1'b1;
    notify(3);
    drain();
    if (hold_count[5] != 2) fail("function mask did not hold the message");
    bar0_expect(PBA0, 32'h0000_0020, "pending under function mask");
    msix_fn_mask = 1'b0;
    drain();
    if (send_count[5] != 2) fail("function mask release did not send");
    bar0_expect(PBA0, 32'h0, "pending cleared after function mask");

    // masked again before the resend lookup: stays pending
    bar0_write(entry_addr(5, DW_VCTRL), 32'h1);
    notify(3);
    drain();
    lookup_on = 1'b0;
    bar0_write(entry_addr(5, DW_VCTRL), 32'h0);
    bar0_write(entry_addr(5, DW_VCTRL), 32'h1);
    lookup_on = 1'b1;
    drain();
    bar0_expect(PBA0, 32'h0000_0020, "remasked before the lookup");
    if (send_count[5] != 2) fail("remasked vector was sent");

    // pending vector 32 shows in the second PBA dword
    set_row(4, 32, 1'b1, 0, 1, 1'b0);
    notify(4);
    drain();
    bar0_expect(PBA1, 32'h0000_0001, "pending bit of vector 32");

    // disabled: nothing sent, nothing made pending
    bar0_write(entry_addr(9, DW_VCTRL), 32'h0);
    set_row(7, 9, 1'b1, 0, 1, 1'b1);
    msix_enable = 1'b0;
    notify(7);
    drain();
    if (drop_count[9] != 1 || send_count[9] != 0) fail("disabled lookup was not dropped");
    bar0_expect(PBA0, 32'h0000_0020, "disabled lookup left no pending bit");
    msix_enable = 1'b1;

    // a second resend after the vector is opened again
    bar0_write(entry_addr(5, DW_VCTRL), 32'h0);
    drain();
    bar0_expect(PBA0, 32'h0, "final pending bits");
    if (send_count[5] != 3) fail("pending message lost");
  endtask

  task automatic test_agg();
    program_table();
    unmask_all();
    msix_enable = 1'b1;
    lookup_on   = 1'b1;
    fw_agg_tick = 16'd0;

    set_row(0, 0, 1'b1, 5, 5, 1'b0);
    set_row(1, 1, 1'b1, 3, 10, 1'b0);
    set_row(2, 2, 1'b1, 3, 10, 1'b1);
    set_row(3, 3, 1'b1, 3, 0, 1'b0);
    set_row(4, 4, 1'b0, 0, 1, 1'b1);
    set_row(5, 5, 1'b1, 0, 10, 1'b0);
    set_row(6, 6, 1'b1, 3, 10, 1'b0);
    set_row(8, 8, 1'b1, 255, 10, 1'b0);

    for (int i = 0; i < 3; i++) notify(0);
    for (int i = 0; i < 10; i++) notify(1);
    for (int i = 0; i < 3; i++) notify(2);
    for (int i = 0; i < 3; i++) notify(3);
    for (int i = 0; i < 3; i++) notify(4);
    for (int i = 0; i < 3; i++) notify(5);
    drain();
    expect_tokens(0, 3, "admin CQ");
    expect_tokens(1, 2, "threshold 3");
    expect_tokens(2, 3, "coalescing disabled");
    expect_tokens(3, 3, "time 0");
    expect_tokens(4, 0, "interrupts disabled");
    expect_tokens(5, 3, "threshold 0");

    // creation clears the count of CQ 1 (two entries left)
    event_op(CSH_QOP_CREATE_CQ, 1);
    for (int i = 0; i < 3; i++) notify(1);
    drain();
    expect_tokens(1, 2, "count cleared by create");
    notify(1);
    drain();
    expect_tokens(1, 3, "threshold after create");

    // the largest threshold
    for (int i = 0; i < 256; i++) notify(8);
    drain();
    expect_tokens(8, 1, "threshold 255");

    // interleaved CQs under heavy backpressure
    tok_ready_pct = 15;
    qrd_ready_pct = 30;
    for (int i = 0; i < 40; i++) begin
      notify(5);
      notify(2);
      notify(1);
    end
    drain(200);
    expect_tokens(5, 43, "threshold 0 under backpressure");
    expect_tokens(2, 43, "coalescing disabled under backpressure");
    expect_tokens(1, 13, "threshold 3 under backpressure");
    tok_ready_pct = 100;
    qrd_ready_pct = 100;

    // invalidate drops the unsignalled entries
    notify(6);
    notify(6);
    event_op(CSH_QOP_INVALIDATE, 0);
    notify(6);
    notify(6);
    drain();
    expect_tokens(6, 0, "below threshold");
    fw_agg_tick = 16'd10;
    idle(150);
    drain();
    expect_tokens(6, 1, "timer after invalidate");
  endtask

  task automatic timed_case(int q, int tick, int time_units, string what);
    longint start;
    longint lo;
    longint hi;
    int     prior;
    set_row(q, q, 1'b1, 7, time_units, 1'b0);
    fw_agg_tick = 16'(tick);
    idle(3);
    prior = tok_count[q];
    lo    = longint'(time_units) * longint'(tick) - longint'(tick);
    hi    = longint'(time_units) * longint'(tick) + longint'(SWEEP) + longint'(SLACK);
    notify(q);
    start = notify_last[q];
    idle(time_units * tick + SWEEP + SLACK + 10);
    drain();
    if (tok_count[q] != prior + 1) begin
      fail($sformatf("%0s: %0d timed messages", what, tok_count[q] - prior));
    end else if (tok_last[q] - start < lo || tok_last[q] - start > hi) begin
      fail($sformatf("%0s: message after %0d cycles", what, tok_last[q] - start));
    end
  endtask

  task automatic test_timer();
    program_table();
    unmask_all();
    msix_enable = 1'b1;
    lookup_on   = 1'b1;

    timed_case(1, 10, 3, "tick 10 time 3");
    timed_case(2, 37, 1, "tick 37 time 1");
    timed_case(3, 1, 8, "tick 1 time 8");
    timed_case(1, 20, 2, "restart after a timed message");

    // tick 0 stops the timers until the tick is written again
    set_row(4, 4, 1'b1, 7, 3, 1'b0);
    fw_agg_tick = 16'd0;
    idle(3);
    notify(4);
    idle(400);
    expect_tokens(4, 0, "tick 0");
    fw_agg_tick = 16'd5;
    idle(3 * 5 + SWEEP + SLACK);
    drain();
    expect_tokens(4, 1, "timer after the tick is set");

    // threshold first, so the timer has nothing left to signal
    set_row(5, 5, 1'b1, 1, 10, 1'b0);
    fw_agg_tick = 16'd10;
    notify(5);
    notify(5);
    idle(250);
    drain();
    expect_tokens(5, 1, "threshold before the timer");

    // entries arriving while the timed message waits for its row are covered
    set_row(6, 6, 1'b1, 200, 1, 1'b0);
    fw_agg_tick = 16'd3;
    qrd_ready_pct = 20;
    for (int i = 0; i < 60; i++) notify(6);
    qrd_ready_pct = 100;
    idle(40);
    drain();
    if (tok_count[6] == 0 || tok_last[6] < notify_last[6]) begin
      fail("last entry of a timed CQ not signalled");
    end
  endtask

  task automatic wait_token(string what);
    int n;
    n = 0;
    while (!irq_token_valid && n < 4 * 10 + SWEEP + SLACK) begin
      idle(1);
      n++;
    end
    if (!irq_token_valid) fail($sformatf("%0s: no timed message waiting", what));
  endtask

  // One timed round of CQ 1 whose token waits for the host write queue while
  // a second entry is notified, in a copy of the row changed by row_change
  task automatic timed_gap_round(int row_change, int expected, string what);
    int prior;
    prior         = tok_count[1];
    tok_ready_pct = 0;
    notify(1);
    wait_token(what);
    case (row_change)
      1:       set_row(1, 1, 1'b1, 0, 2, 1'b0);
      2:       set_row(1, 1, 1'b1, 2, 2, 1'b1);
      3: begin
        event_op(CSH_QOP_DELETE_CQ, 1);
        event_op(CSH_QOP_CREATE_CQ, 1);
      end
      default: ;
    endcase
    notify(1);
    idle(5);
    tok_ready_pct = 100;
    idle(2 * 10 + SWEEP + SLACK + 20);
    drain();
    expect_tokens(1, prior + expected, what);
    set_row(1, 1, 1'b1, 2, 2, 1'b0);
  endtask

  task automatic test_timed_gap();
    longint start;
    longint lo;
    longint hi;
    program_table();
    unmask_all();
    msix_enable = 1'b1;
    lookup_on   = 1'b1;
    fw_agg_tick = 16'd10;
    set_row(1, 1, 1'b1, 2, 2, 1'b0);
    idle(3);

    // the timed token of CQ 1 waits for the host write queue
    tok_ready_pct = 0;
    notify(1);
    wait_token("first entry");

    // an entry answered while the token waits
    notify(1);
    idle(5);

    // an entry queued ahead of the token and answered after it
    qrd_ready_pct = 0;
    @(negedge clk);
    queue_entry(1);
    wait_notified();
    idle(3);
    tok_ready_pct = 100;
    while (tok_count[1] == 0) idle(1);
    idle(3);
    qrd_ready_pct = 100;
    idle(2 * 10 + SWEEP + SLACK + 20);
    drain();
    expect_tokens(1, 1, "entries queued ahead of a waiting timed message");

    // count and timer as if those entries had been signalled, so the next
    // entry is below the threshold and gets a timed message of its own
    lo = 10;
    hi = 2 * 10 + longint'(SWEEP) + longint'(SLACK);
    notify(1);
    start = notify_last[1];
    idle(2 * 10 + SWEEP + SLACK + 20);
    drain();
    expect_tokens(1, 2, "entry after the timed message");
    if (tok_count[1] == 2 && (tok_last[1] - start < lo || tok_last[1] - start > hi)) begin
      fail($sformatf("entry after the timed message: message after %0d cycles", tok_last[1] - start));
    end

    // THR 0 or CD set by SET_AGG in the gap asks for no message of its own.
    // CREATE_CQ in the gap starts the CQ afresh, so its next entry is counted.
    timed_gap_round(1, 1, "threshold reached in the gap");
    timed_gap_round(2, 1, "coalescing disabled in the gap");
    timed_gap_round(3, 2, "CQ created again in the gap");
    timed_gap_round(0, 1, "plain round after the gap cases");
  endtask

  task automatic test_sweep();
    program_table();
    unmask_all();
    msix_enable = 1'b1;
    lookup_on   = 1'b1;

    // back-to-back entries read the count the previous one wrote
    fw_agg_tick = 16'd0;
    set_row(9, 9, 1'b1, 2, 50, 1'b0);
    set_row(10, 10, 1'b1, 255, 50, 1'b0);
    set_row(11, 11, 1'b1, 0, 50, 1'b0);
    set_row(12, 12, 1'b1, 5, 0, 1'b0);
    notify_burst(9, 30);
    notify_burst(10, 512);
    notify_burst(11, 20);
    notify_burst(12, 10);
    drain();
    expect_tokens(9, 10, "threshold 2, back to back");
    expect_tokens(10, 2, "threshold 255, back to back");
    expect_tokens(11, 20, "threshold 0, back to back");
    expect_tokens(12, 10, "time 0, back to back");

    // the largest time
    timed_case(13, 1, 255, "tick 1 time 255");
    timed_case(14, 3, 255, "tick 3 time 255");
    timed_case(15, 1, 1, "tick 1 time 1");

    // every I/O CQ armed at once, each signalled once. Timed messages of
    // different CQs queue behind one another for their attribute rows, so only
    // the count is checked here and the bound by the single-CQ cases above.
    clear_observed();
    fw_agg_tick = 16'd2;
    for (int q = 1; q < NQ; q++) set_row(q, q, 1'b1, 255, 3, 1'b0);
    for (int q = 1; q < NQ; q++) notify(q);
    idle(3 * 2 + SWEEP + SLACK + 40);
    drain(200);
    for (int q = 1; q < NQ; q++) expect_tokens(q, 1, "all CQs armed");

    // entries of one CQ keep arriving while its deadline is swept
    clear_observed();
    fw_agg_tick = 16'd1;
    set_row(16, 16, 1'b1, 255, 2, 1'b0);
    sweep_meets = 0;
    for (int i = 0; i < 300; i++) begin
      notify_burst(16, urand(1, 8));
      idle(urand(0, 6));
    end
    idle(2 * 1 + SWEEP + SLACK);
    drain();
    if (sweep_meets == 0) fail("no entry met a sweep of its own CQ");
    if (tok_count[16] == 0 || tok_last[16] < notify_last[16]) begin
      fail("last entry of a swept CQ not signalled");
    end
    if (tok_count[16] > notify_count[16]) fail("more messages than entries");
  endtask

  task automatic test_reset();
    logic [31:0] rdata;
    program_table();
    unmask_all();
    msix_enable   = 1'b1;
    lookup_on     = 1'b1;
    fw_agg_tick   = 16'd4;
    tok_ready_pct = 50;
    for (int q = 0; q < 8; q++) set_row(q, q, 1'b1, q % 3, 2, 1'b0);

    fork
      begin
        for (int i = 0; i < 200 && rst_n; i++) notify(urand(0, 7));
      end
      begin
        idle(urand(150, 250));
        apply_reset();

        // an access in the first cycle after the reset ends
        bar0_access(1'b0, entry_addr(0, DW_VCTRL), 32'h0, 4'h0, rdata, 1'b1);
      end
    join
    if (rdata !== 32'h1) fail("vector 0 unmasked in the first cycle after reset");
    for (int v = 0; v < NV; v++) bar0_expect(entry_addr(v, DW_VCTRL), 32'h1, "mask after reset");
    bar0_expect(PBA0, 32'h0, "PBA after reset");
    bar0_expect(PBA1, 32'h0, "PBA upper after reset");

    // aggregation state is clear: one entry is below a threshold of 1
    clear_observed();
    tok_ready_pct = 100;
    fw_agg_tick   = 16'd0;
    set_row(1, 1, 1'b1, 1, 2, 1'b0);
    notify(1);
    drain();
    expect_tokens(1, 0, "count cleared by reset");
    notify(1);
    drain();
    expect_tokens(1, 1, "threshold after reset");
  endtask

  task automatic test_random();
    int nq = 12;
    program_table();
    unmask_all();
    for (int v = 0; v < NV; v += 5) bar0_write(entry_addr(v, DW_VCTRL), 32'h1);
    msix_enable   = 1'b1;
    lookup_on     = 1'b1;
    fw_agg_tick   = 16'd7;
    tok_ready_pct = 60;
    qrd_ready_pct = 50;
    for (int q = 0; q < nq; q++) begin
      set_row(q, q, urand(0, 7) != 0, urand(0, 4), urand(0, 4), urand(0, 5) == 0);
    end

    fork
      begin
        for (int i = 0; i < 1500; i++) begin
          notify(urand(0, nq - 1));
          if (urand(0, 3) == 0) idle(urand(1, 12));
        end
      end
      begin
        for (int i = 0; i < 150; i++) begin
          int v = urand(0, NV - 1);
          bar0_expect(entry_addr(v, DW_HI), tbl_hi[v], "table read under traffic");
          idle(urand(0, 20));
        end
      end
    join

    tok_ready_pct = 100;
    idle(5 * 7 + SWEEP + SLACK);
    drain(100);
    for (int q = 0; q < nq; q++) begin
      if (!row_ien[q]) begin
        expect_tokens(q, 0, "IEN clear under traffic");
      end else if (notify_count[q] > 0) begin
        if (tok_count[q] == 0 || tok_last[q] < notify_last[q]) begin
          fail($sformatf("CQ %0d: last entry not signalled", q));
        end
        if (tok_count[q] > notify_count[q]) begin
          fail($sformatf("CQ %0d: %0d messages for %0d entries", q, tok_count[q],
                         notify_count[q]));
        end
        if ((q == 0 || row_cd[q] || row_time[q] == 0) && tok_count[q] != notify_count[q]) begin
          fail($sformatf("CQ %0d: unaggregated CQ merged entries", q));
        end
      end
    end
    for (int v = 0; v < nq; v += 5) begin
      if (tok_count[v] > 0 && (send_count[v] != 0 || !mdl_pba[v])) begin
        fail($sformatf("masked vector %0d was sent", v));
      end
    end
    bar0_expect(PBA0, pba_word(0), "PBA after traffic");
    bar0_expect(PBA1, pba_word(1), "PBA upper after traffic");
  endtask

  // ----------------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------------
  initial begin
    int seed;
    errors = 0;
    cyc    = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "irq_random";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));

    msix_enable       = 1'b0;
    msix_fn_mask      = 1'b0;
    regs_msix_valid   = 1'b0;
    regs_msix_write   = 1'b0;
    regs_msix_addr    = '0;
    regs_msix_wdata   = '0;
    regs_msix_wstrb   = '0;
    fw_msixrd_valid   = 1'b0;
    fw_msixrd_addr    = '0;
    qctx_evt_valid    = 1'b0;
    qctx_evt_op       = '0;
    qctx_evt_qid      = '0;
    cpl_irq_valid     = 1'b0;
    cpl_irq_cqid      = '0;
    cpl_cqe_valid     = 1'b0;
    cpl_cqe_ready     = 1'b0;
    ntf_asked         = 0;
    ntf_taken         = 0;
    dma_lookup_vector = '0;
    fw_agg_tick       = 16'd0;
    tok_ready_pct     = 100;
    qrd_ready_pct     = 100;
    lookup_on         = 1'b0;
    bar0_rsp_seen     = 0;
    for (int q = 0; q < NQ; q++) set_row(q, q, 1'b1, 0, 0, 1'b0);
    clear_observed();

    // Asynchronous reset is seen only on a falling edge, so it starts high
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    case (test_name)
      "irq_table":  test_table();
      "irq_mask":   test_mask();
      "irq_agg":    test_agg();
      "irq_timer":  test_timer();
      "irq_timed_gap": test_timed_gap();
      "irq_sweep":  test_sweep();
      "irq_reset":  test_reset();
      "irq_random": test_random();
      default:      fail("unknown test");
    endcase

    idle(5);
    if (errors == 0) $display("PASS %0s", test_name);
    else $display("FAIL %0s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    repeat (400000) @(posedge clk);
    $display("FAIL %0s: timeout", test_name);
    $finish;
  end

endmodule
