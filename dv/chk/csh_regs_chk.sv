// ============================================================================
// csh_regs_chk.sv
// Checker bound into csh_regs
// ============================================================================

module csh_regs_chk #(
    parameter int NUM_QUEUES = 33,
    parameter int QID_W      = 6,
    parameter int QOP_W      = 3,
    parameter int PTR_W      = 12,
    parameter int CEVT_W     = 3,
    parameter int MSIX_AW    = 13,
    parameter int CNT_W      = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    // BAR0
    input logic                        s_axil_awvalid,
    input logic                        s_axil_awready,
    input logic [                13:0] s_axil_awaddr,
    input logic                        s_axil_wvalid,
    input logic                        s_axil_wready,
    input logic [                31:0] s_axil_wdata,
    input logic [                 3:0] s_axil_wstrb,
    input logic                        s_axil_bvalid,
    input logic                        s_axil_bready,
    input logic [                 1:0] s_axil_bresp,
    input logic                        s_axil_arvalid,
    input logic                        s_axil_arready,
    input logic [                13:0] s_axil_araddr,
    input logic                        s_axil_rvalid,
    input logic                        s_axil_rready,
    input logic [                31:0] s_axil_rdata,
    input logic [                 1:0] s_axil_rresp,
    // MSI-X forward
    input logic                        msix_valid,
    input logic                        msix_ready,
    input logic                        msix_write,
    input logic [         MSIX_AW-1:0] msix_addr,
    input logic [                31:0] msix_wdata,
    input logic [                 3:0] msix_wstrb,
    input logic                        msix_rsp_valid,
    input logic [           CNT_W-1:0] msix_issued,
    input logic [           CNT_W-1:0] msix_done,
    // Queue primitives and row reads
    input logic                        prim_valid,
    input logic                        prim_ready,
    input logic [           QOP_W-1:0] prim_op,
    input logic [                63:0] prim_base,
    input logic [           PTR_W-1:0] prim_qsize,
    input logic                        prim_done,
    input logic                        qrd_valid,
    input logic                        qrd_ready,
    input logic [           QID_W-1:0] qrd_qid,
    input logic                        qrd_rsp,
    // Controller
    input logic                        fetch_enable,
    input logic                        ctrl_stop,
    input logic                        csts_rdy,
    input logic                        csts_cfs,
    input logic [                 1:0] csts_shst,
    input logic                        cmd_init_done,
    input logic                        fw_shutdown_ack,
    input logic                        cmd_mbox_taken,
    input logic                        cc_en,
    input logic                        shn_normal,
    input logic                        fw_shn_normal,
    input logic                        shn_drained,
    input logic                        shn_ack_held,
    input logic                        idle_done,
    input logic [      NUM_QUEUES-1:0] sq_valid,
    input logic [      NUM_QUEUES-1:0] cq_valid,
    input logic                        evt_valid,
    input logic [          CEVT_W-1:0] evt_code,
    // Doorbells
    input logic                        sq_db_valid,
    input logic [           QID_W-1:0] sq_db_qid,
    input logic                        cq_db_valid,
    input logic                        cq_db_ready,
    input logic [           QID_W-1:0] cq_db_qid,
    input logic [           PTR_W-1:0] cq_db_value,
    input logic                        cq_done_valid,
    input logic                        cq_done_ok,
    input logic                        dberr_valid,
    input logic [                 1:0] dberr_reason,
    // SQ tail RAM
    input logic                        sqt_rd_valid,
    input logic [           QID_W-1:0] sqt_rd_qid,
    input logic [           PTR_W-1:0] sqt_rd_data,
    input logic                        tail_wen,
    input logic [           QID_W-1:0] tail_waddr,
    input logic [           PTR_W-1:0] tail_wdata,
    input logic                        db_apply,
    input logic                        qctx_evt_valid,
    input logic [           QOP_W-1:0] qctx_evt_op,
    input logic [           QID_W-1:0] qctx_evt_qid
);

  `include "csh_msg.vh"

  // ----------------------------------------------------------------------------
  // BAR0 port
  // ----------------------------------------------------------------------------
  csh_axil_chk #(
      .ADDR_W(14),
      .DATA_W(32)
  ) u_axil_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  // ----------------------------------------------------------------------------
  // Handshakes to the other units
  // ----------------------------------------------------------------------------
  csh_vr_chk #(
      .WIDTH(1 + MSIX_AW + 32 + 4)
  ) u_msix_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(msix_valid),
      .ready(msix_ready),
      .data ({msix_write, msix_addr, msix_wdata, msix_wstrb})
  );

  csh_vr_chk #(
      .WIDTH(QOP_W + 64 + PTR_W)
  ) u_prim_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(prim_valid),
      .ready(prim_ready),
      .data ({prim_op, prim_base, prim_qsize})
  );

  csh_vr_chk #(
      .WIDTH(QID_W)
  ) u_qrd_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(qrd_valid),
      .ready(qrd_ready),
      .data (qrd_qid)
  );

  // ----------------------------------------------------------------------------
  // One request outstanding on each request channel
  // ----------------------------------------------------------------------------
  logic msix_open;
  logic prim_open;
  logic qrd_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msix_open <= 1'b0;
      prim_open <= 1'b0;
      qrd_open  <= 1'b0;
    end else begin
      if (msix_valid && msix_ready) msix_open <= 1'b1;
      else if (msix_rsp_valid) msix_open <= 1'b0;
      if (prim_valid && prim_ready) prim_open <= 1'b1;
      else if (prim_done) prim_open <= 1'b0;
      if (qrd_valid && qrd_ready) qrd_open <= 1'b1;
      else if (qrd_rsp) qrd_open <= 1'b0;
    end
  end

  a_msix_single :
  assert property (@(posedge clk) disable iff (!rst_n) msix_valid |-> !msix_open)
  else $error("csh_regs_chk: second MSI-X request while one is open");

  a_msix_rsp_owed :
  assert property (@(posedge clk) disable iff (!rst_n) msix_rsp_valid |-> msix_open)
  else $error("csh_regs_chk: MSI-X answer without a request");

  // MSI-X write answered on B only after the interrupt unit answered it
  logic msix_wr_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) msix_wr_owed <= 1'b0;
    else if (msix_valid && msix_write) msix_wr_owed <= 1'b1;
    else if (msix_rsp_valid) msix_wr_owed <= 1'b0;
  end

  a_msix_wr_bresp :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> !msix_wr_owed && !(msix_valid && msix_write))
  else $error("csh_regs_chk: BAR0 write answered before its MSI-X table write");

  a_prim_single :
  assert property (@(posedge clk) disable iff (!rst_n) prim_valid |-> !prim_open)
  else $error("csh_regs_chk: second primitive while one is open");

  a_prim_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) prim_done |-> prim_open)
  else $error("csh_regs_chk: primitive done without a primitive");

  // Bits 11:0 of ASQ and ACQ are reserved, so an admin queue starts on a page
  a_prim_base_page :
  assert property (@(posedge clk) disable iff (!rst_n) prim_valid |-> (prim_base[11:0] == 12'h000))
  else $error("csh_regs_chk: admin queue base %h not page aligned", prim_base);

  a_qrd_single :
  assert property (@(posedge clk) disable iff (!rst_n) qrd_valid |-> !qrd_open)
  else $error("csh_regs_chk: second row read while one is open");

  a_qrd_rsp_owed :
  assert property (@(posedge clk) disable iff (!rst_n) qrd_rsp |-> qrd_open)
  else $error("csh_regs_chk: row answer without a read");

  // ----------------------------------------------------------------------------
  // Read hold behind MSI-X writes
  // ----------------------------------------------------------------------------
  // Messages still owed to the read in flight, counted down from the
  // outstanding number at its arrival
  int               owed;
  logic [CNT_W-1:0] done_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed      <= 0;
      done_prev <= '0;
    end else begin
      done_prev <= msix_done;
      if (s_axil_arvalid && s_axil_arready) begin
        owed <= int'(CNT_W'(msix_issued - msix_done));
      end else if (owed > 0) begin
        owed <= owed - int'(CNT_W'(msix_done - done_prev));
      end
    end
  end

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> (owed - int'(CNT_W'(msix_done - done_prev))) <= 0)
  else $error("csh_regs_chk: BAR0 read answered with MSI-X writes still owed");

  c_read_held :
  cover property (@(posedge clk) disable iff (!rst_n) (owed > 0) && !s_axil_rvalid);

  // ----------------------------------------------------------------------------
  // Controller invariants
  // ----------------------------------------------------------------------------
  a_fetch_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_enable |-> csts_rdy && !csts_cfs && (csts_shst == 2'b00))
  else $error("csh_regs_chk: fetching enabled while not ready");

  a_stop_no_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_stop |-> !fetch_enable)
  else $error("csh_regs_chk: fetching enabled during a stop");

  a_shst_code :
  assert property (@(posedge clk) disable iff (!rst_n) csts_shst != 2'b11)
  else $error("csh_regs_chk: reserved SHST value");

  a_rdy_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(csts_rdy) |-> cmd_init_done)
  else $error("csh_regs_chk: RDY rose before initialisation finished");

  a_rdy_with_admin :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      csts_rdy
  ) |-> sq_valid[0] && cq_valid[0])
  else $error("csh_regs_chk: RDY rose without the admin queue pair");

  a_rdy_fall_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      csts_rdy
  ) |-> (sq_valid == '0) && (cq_valid == '0))
  else $error("csh_regs_chk: RDY fell while queues are valid");

  // An acknowledge arrives one cycle after its write and counts only if
  // SHST was already 01b or 10b in the write cycle
  logic shst_was_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shst_was_set <= 1'b0;
    else shst_was_set <= (csts_shst != 2'b00);
  end

  wire  ack_counts = fw_shutdown_ack && shst_was_set && (csts_shst != 2'b00);

  // An entry taken by the mailbox during a normal shutdown voids every
  // acknowledge before it, including one that arrives in the same cycle
  wire  ack_drop = shn_normal && cc_en && !shn_drained && cmd_mbox_taken;

  logic ack_seen;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_seen <= 1'b0;
    end else if (csts_shst == 2'b00) begin
      ack_seen <= 1'b0;
    end else if (ack_drop) begin
      ack_seen <= 1'b0;
    end else if (ack_counts) begin
      ack_seen <= 1'b1;
    end
  end

  a_shst_done_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) (csts_shst == 2'b10) && $past(
      csts_shst == 2'b01
  ) |-> ack_seen)
  else $error("csh_regs_chk: shutdown complete without the firmware acknowledge");

  // ----------------------------------------------------------------------------
  // Acknowledge against the refusal in csh_fw
  // ----------------------------------------------------------------------------
  // csh_fw refuses an acknowledge written with the mailbox held while
  // fw_shn_normal is set. Every cycle of a normal shutdown must be covered by
  // it, and an acknowledge taken in a normal shutdown must have been written
  // under it, so no acknowledge escapes the refusal.
  a_shn_view_in_normal :
  assert property (@(posedge clk) disable iff (!rst_n) shn_normal |-> fw_shn_normal)
  else $error("csh_regs_chk: normal shutdown without the refusal view set");

  a_shn_view_in_shutdown :
  assert property (@(posedge clk) disable iff (!rst_n)
      fw_shn_normal |-> csts_rdy && (csts_shst != 2'b00))
  else $error("csh_regs_chk: refusal view set outside a shutdown");

  a_ack_taken_in_shutdown :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      shn_ack_held
  ) |-> $past(
      csts_shst != 2'b00, 2
  ))
  else $error("csh_regs_chk: acknowledge taken that was written before the shutdown started");

  a_ack_taken_under_view :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      shn_ack_held
  ) && $past(
      fw_shn_normal
  ) |-> $past(
      fw_shn_normal, 2
  ))
  else $error("csh_regs_chk: acknowledge taken in a normal shutdown without the refusal view");

  c_ack_before_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      fw_shutdown_ack && !shst_was_set && (csts_shst != 2'b00));

  // ----------------------------------------------------------------------------
  // Acknowledge dropped by a mailbox entry
  // ----------------------------------------------------------------------------
  a_mbox_drops_ack :
  assert property (@(posedge clk) disable iff (!rst_n) ack_drop |=> !shn_ack_held)
  else $error("csh_regs_chk: acknowledge kept after a mailbox entry in a normal shutdown");

  // The drain must not end in the cycle of a mailbox entry, because the end
  // of the drain takes priority over the drop. The entry holds the hardware
  // path until its handshake, so the idle run has restarted by then.
  a_mbox_not_drained :
  assert property (@(posedge clk) disable iff (!rst_n) ack_drop |-> !idle_done)
  else $error("csh_regs_chk: normal shutdown drained in the cycle of a mailbox entry");

  // A dropped acknowledge raises SHN_NORMAL again. The count starts in the
  // cycle after the drop, and an event two or more cycles later is its own.
  localparam int RENOTIFY_LIMIT = 12;

  int renotify_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      renotify_wait <= 0;
    end else if (ack_drop && (shn_ack_held || ack_counts)) begin
      renotify_wait <= 1;
    end else if ((renotify_wait >= 2) && evt_valid && (evt_code == CSH_CEVT_SHN_NORMAL)) begin
      renotify_wait <= 0;
    end else if (renotify_wait != 0) begin
      renotify_wait <= renotify_wait + 1;
    end
  end

  a_drop_renotified :
  assert property (@(posedge clk) disable iff (!rst_n) renotify_wait <= RENOTIFY_LIMIT)
  else $error("csh_regs_chk: no SHN_NORMAL event after a dropped acknowledge");

  a_evt_code :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> !$isunknown(
      evt_code
  ) && (evt_code <= CSH_CEVT_DISABLED))
  else $error("csh_regs_chk: unknown controller event code");

  // ----------------------------------------------------------------------------
  // Doorbells
  // ----------------------------------------------------------------------------
  a_db_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {sq_db_valid, cq_db_valid, dberr_valid}
  ))
  else $error("csh_regs_chk: two doorbell outputs in one cycle");

  a_sq_db_qid :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_db_valid |-> (32'(sq_db_qid) < NUM_QUEUES))
  else $error("csh_regs_chk: SQ doorbell event for a QID beyond the queues");

  // ----------------------------------------------------------------------------
  // SQ tail RAM
  // ----------------------------------------------------------------------------
  // Rows as written through the write port, with a flag for rows never written
  // since reset, whose contents are not known
  logic [PTR_W-1:0] tail_shadow  [NUM_QUEUES];
  logic             tail_known   [NUM_QUEUES];
  logic             sqt_rd_owed;
  logic             sqt_rd_check;
  logic [PTR_W-1:0] sqt_rd_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int row = 0; row < NUM_QUEUES; row++) tail_known[row] <= 1'b0;
      sqt_rd_owed  <= 1'b0;
      sqt_rd_check <= 1'b0;
    end else begin
      if (tail_wen && (32'(tail_waddr) < NUM_QUEUES)) begin
        tail_shadow[tail_waddr] <= tail_wdata;
        tail_known[tail_waddr]  <= 1'b1;
      end
      sqt_rd_owed  <= sqt_rd_valid;
      sqt_rd_check <= sqt_rd_valid && (32'(sqt_rd_qid) < NUM_QUEUES) && tail_known[sqt_rd_qid];
      if (sqt_rd_valid && (32'(sqt_rd_qid) < NUM_QUEUES)) begin
        sqt_rd_expect <= tail_shadow[sqt_rd_qid];
      end
    end
  end

  a_sqt_rd_qid :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqt_rd_valid |-> !$isunknown(sqt_rd_qid) && (32'(sqt_rd_qid) < NUM_QUEUES))
  else $error("csh_regs_chk: SQ tail read of a QID beyond the queues");

  a_sqt_rd_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqt_rd_owed && sqt_rd_check |-> (sqt_rd_data == sqt_rd_expect))
  else $error("csh_regs_chk: SQ tail read data %0d, row held %0d when read",
              sqt_rd_data, sqt_rd_expect);

  a_tail_waddr :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_wen |-> (32'(tail_waddr) < NUM_QUEUES))
  else $error("csh_regs_chk: SQ tail write beyond the queues");

  // The doorbell event must follow the write of its row
  a_sq_db_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_db_valid |-> $past(tail_wen) && ($past(tail_waddr) == sq_db_qid))
  else $error("csh_regs_chk: SQ %0d doorbell event without its row written the cycle before",
              sq_db_qid);

  a_tail_clear_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      qctx_evt_valid && (qctx_evt_op == CSH_QOP_CREATE_SQ) |->
      tail_wen && (tail_waddr == qctx_evt_qid) && (tail_wdata == '0))
  else $error("csh_regs_chk: Create SQ %0d did not clear its tail", qctx_evt_qid);

  // ----------------------------------------------------------------------------
  // CQ head doorbells and verdicts
  // ----------------------------------------------------------------------------
  csh_vr_chk #(
      .WIDTH(QID_W + PTR_W)
  ) u_cq_db_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cq_db_valid),
      .ready(cq_db_ready),
      .data ({cq_db_qid, cq_db_value})
  );

  logic cq_owed;
  wire  cq_sent = cq_db_valid && cq_db_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_owed <= 1'b0;
    end else if (cq_sent && !cq_done_valid) begin
      cq_owed <= 1'b1;
    end else if (cq_done_valid) begin
      cq_owed <= 1'b0;
    end
  end

  a_cq_db_single :
  assert property (@(posedge clk) disable iff (!rst_n) cq_db_valid |-> !cq_owed)
  else $error("csh_regs_chk: CQ doorbell sent while a verdict is owed");

  a_cq_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) cq_done_valid |-> cq_owed || cq_sent)
  else $error("csh_regs_chk: CQ doorbell verdict without a doorbell");

  a_cq_db_qid :
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_db_valid |-> (32'(cq_db_qid) < NUM_QUEUES))
  else $error("csh_regs_chk: CQ doorbell for a QID beyond the queues");

  a_bresp_after_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> !cq_owed && !cq_db_valid)
  else $error("csh_regs_chk: BAR0 write answered before the CQ doorbell verdict");

  // CQ seen invalid between the send of its doorbell and the verdict
  logic             cq_gone_q;
  logic [QID_W-1:0] cq_qid_q;
  wire  [QID_W-1:0] cq_qid_now = cq_db_valid ? cq_db_qid : cq_qid_q;
  wire              cq_gone_now = (cq_db_valid || cq_owed) && !cq_valid[cq_qid_now];
  wire              cq_verdict_gone = cq_done_valid && (cq_gone_q || cq_gone_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_gone_q <= 1'b0;
      cq_qid_q  <= '0;
    end else begin
      if (cq_db_valid) cq_qid_q <= cq_db_qid;
      if (cq_done_valid) cq_gone_q <= 1'b0;
      else if (cq_gone_now) cq_gone_q <= 1'b1;
    end
  end

  a_gone_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(cq_verdict_gone, 2) |-> dberr_valid && (dberr_reason == CSH_DBERR_ABSENT))
  else $error("csh_regs_chk: doorbell of a CQ deleted before its verdict not reported as ABSENT");

  // A refusal is reported two cycles later as BEYOND, and BEYOND has no other cause
  a_refusal_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(cq_done_valid && !cq_done_ok && !cq_verdict_gone, 2) |->
      dberr_valid && (dberr_reason == CSH_DBERR_BEYOND))
  else $error("csh_regs_chk: refused CQ doorbell not reported as BEYOND");

  a_beyond_from_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
      dberr_valid && (dberr_reason == CSH_DBERR_BEYOND) |-> $past(cq_done_valid && !cq_done_ok, 2))
  else $error("csh_regs_chk: BEYOND reported without a refusal");

  // ----------------------------------------------------------------------------
  // Cover points
  // ----------------------------------------------------------------------------
  c_aw_before_w :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && s_axil_awready && !s_axil_wvalid);

  c_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && s_axil_wready && !s_axil_awvalid);

  c_aw_with_w :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready);

  c_dberr :
  cover property (@(posedge clk) disable iff (!rst_n) dberr_valid);

  c_cq_gone :
  cover property (@(posedge clk) disable iff (!rst_n) cq_verdict_gone);

  c_cq_refused :
  cover property (@(posedge clk) disable iff (!rst_n) cq_done_valid && !cq_done_ok);

  c_cq_done_with_send :
  cover property (@(posedge clk) disable iff (!rst_n) cq_sent && cq_done_valid);

  c_tail_clear_meets_doorbell :
  cover property (@(posedge clk) disable iff (!rst_n)
      db_apply && qctx_evt_valid && (qctx_evt_op == CSH_QOP_CREATE_SQ));

  c_sqt_read_meets_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      sqt_rd_valid && tail_wen && (sqt_rd_qid == tail_waddr));

  c_ack_drop_held :
  cover property (@(posedge clk) disable iff (!rst_n) ack_drop && shn_ack_held && !fw_shutdown_ack);

  c_ack_drop_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) ack_drop && ack_counts && !shn_ack_held);

  c_shutdown_done :
  cover property (@(posedge clk) disable iff (!rst_n) csts_shst == 2'b10);

  c_fatal :
  cover property (@(posedge clk) disable iff (!rst_n) csts_cfs && csts_rdy);

endmodule
