// ============================================================================
// csh_regs_tb.sv
// Unit testbench for the register file with the queue context
// ============================================================================

module csh_regs_tb;

  // ----------------------------------------------------------------------------
  // Sizes, offsets and codes
  // ----------------------------------------------------------------------------
  localparam int NQ = 33;
  localparam int PTR_W = 12;

  localparam bit [13:0] A_CAP = 14'h0000;
  localparam bit [13:0] A_CAP_HI = 14'h0004;
  localparam bit [13:0] A_VS = 14'h0008;
  localparam bit [13:0] A_INTMS = 14'h000C;
  localparam bit [13:0] A_INTMC = 14'h0010;
  localparam bit [13:0] A_CC = 14'h0014;
  localparam bit [13:0] A_CSTS = 14'h001C;
  localparam bit [13:0] A_NSSR = 14'h0020;
  localparam bit [13:0] A_AQA = 14'h0024;
  localparam bit [13:0] A_ASQ = 14'h0028;
  localparam bit [13:0] A_ASQ_HI = 14'h002C;
  localparam bit [13:0] A_ACQ = 14'h0030;
  localparam bit [13:0] A_ACQ_HI = 14'h0034;
  localparam bit [13:0] A_DB = 14'h1000;
  localparam bit [13:0] A_MSIX = 14'h2000;

  localparam bit [31:0] CAP_LO_VAL = 32'h1403_0FFF;
  localparam bit [31:0] CAP_HI_VAL = 32'h0000_0020;
  localparam bit [31:0] VS_VAL = 32'h0001_0400;

  localparam bit [2:0] EVT_ENABLE = 3'd0;
  localparam bit [2:0] EVT_DISABLE = 3'd1;
  localparam bit [2:0] EVT_SHN_NORMAL = 3'd2;
  localparam bit [2:0] EVT_SHN_ABRUPT = 3'd3;
  localparam bit [2:0] EVT_BAD_CONFIG = 3'd4;
  localparam bit [2:0] EVT_FATAL = 3'd5;
  localparam bit [2:0] EVT_DISABLED = 3'd6;

  localparam int DB_ABSENT = 0;
  localparam int DB_SIZE = 1;
  localparam int DB_BEYOND = 2;
  localparam int DB_NOT_READY = 3;
  localparam int DB_OK = 4;

  localparam bit [2:0] OP_CREATE_SQ = 3'd0;
  localparam bit [2:0] OP_CREATE_CQ = 3'd1;
  localparam bit [2:0] OP_DELETE_SQ = 3'd2;
  localparam bit [2:0] OP_DELETE_CQ = 3'd3;

  // ----------------------------------------------------------------------------
  // Clock, reset and test control
  // ----------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // A falling edge at the start applies the asynchronous reset
  initial #1 rst_n = 1'b0;
  always #5 clk = ~clk;

  string       test_name;
  int unsigned seed;
  int unsigned errors = 0;
  longint      cycle = 0;
  bit          fast_host = 1'b0;
  longint      last_b_cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    errors++;
    $display("ERROR [%0d] %s", cycle, text);
  endfunction

  // ----------------------------------------------------------------------------
  // Signals
  // ----------------------------------------------------------------------------
  logic                awvalid;
  logic                awready;
  logic [        13:0] awaddr;
  logic                wvalid;
  logic                wready;
  logic [        31:0] wdata;
  logic [         3:0] wstrb;
  logic                bvalid;
  logic                bready;
  logic [         1:0] bresp;
  logic                arvalid;
  logic                arready;
  logic [        13:0] araddr;
  logic                rvalid;
  logic                rready;
  logic [        31:0] rdata;
  logic [         1:0] rresp;

  logic                msix_valid;
  logic                msix_write;
  logic [        12:0] msix_addr;
  logic [        31:0] msix_wdata;
  logic [         3:0] msix_wstrb;
  logic                msix_ready;
  logic                msix_rsp_valid;
  logic [        31:0] msix_rsp_rdata;
  logic [         7:0] msix_issued;
  logic [         7:0] msix_done;

  logic                rq_valid;
  logic [         2:0] rq_op;
  logic [         5:0] rq_qid;
  logic [        63:0] rq_base;
  logic [        11:0] rq_qsize;
  logic [         5:0] rq_cqid;
  logic [         1:0] rq_prio;
  logic [         5:0] rq_iv;
  logic                rq_ien;
  logic [         7:0] rq_thr;
  logic [         7:0] rq_time;
  logic                rq_cd;
  logic                rq_ready;
  logic                rq_done;
  logic [         1:0] rq_result;

  logic                fq_valid;
  logic [         2:0] fq_op;
  logic [         5:0] fq_qid;
  logic [        63:0] fq_base;
  logic [        11:0] fq_qsize;
  logic [         5:0] fq_cqid;
  logic                fq_ready;
  logic                fq_done;
  logic [         1:0] fq_result;

  logic                regs_qrd_valid;
  logic [         5:0] regs_qrd_qid;
  logic                regs_qrd_ready;
  logic                regs_rd_rsp;
  logic [         2:0] bg_valid;
  logic [         5:0] bg_qid         [3];
  logic [         2:0] bg_ready;
  logic [         2:0] bg_rsp;
  logic [       255:0] qrow;

  logic [      NQ-1:0] sq_valid;
  logic [      NQ-1:0] cq_valid;
  logic [      NQ-1:0] sq_deleting;
  logic                qevt_valid;
  logic [         2:0] qevt_op;
  logic [         5:0] qevt_qid;

  logic                sqt_rd_valid;
  logic [         5:0] sqt_rd_qid;
  logic [   PTR_W-1:0] sqt_rd_data;
  logic                sq_db_valid;
  logic [         5:0] sq_db_qid;
  logic                cq_db_valid;
  logic                cq_db_ready;
  logic [         5:0] cq_db_qid;
  logic [   PTR_W-1:0] cq_db_value;
  logic                cq_done_valid;
  logic                cq_done_ok;
  logic [         5:0] cpl_qid;
  logic                regs_evt_valid;
  logic [         2:0] regs_evt_op;
  logic [         5:0] regs_evt_qid;
  logic                fetch_enable;
  logic                arb_wrr;
  logic                ctrl_stop;
  logic [        31:0] regs_cc;
  logic                evt_valid;
  logic [         2:0] evt_code;
  logic                dberr_valid;
  logic                dberr_sq;
  logic [         5:0] dberr_qid;
  logic [        31:0] dberr_value;
  logic [         1:0] dberr_reason;

  logic                shutdown_ack;
  logic                fw_shn_normal;
  logic                fw_ack;
  logic                fetch_idle;
  logic                cmd_idle;
  logic                cmd_hw_idle;
  logic                mbox_taken;
  logic                dma_idle;
  logic                cpl_idle;
  logic                init_done;
  logic                fetch_fatal;
  logic                dma_fatal;
  logic [      NQ-1:0] fetch_sq_idle;

  // ----------------------------------------------------------------------------
  // Units
  // ----------------------------------------------------------------------------
  csh_regs #(
      .NUM_QUEUES(NQ),
      .NUM_CTX   (256)
  ) u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_awvalid       (awvalid),
      .s_axil_awready       (awready),
      .s_axil_awaddr        (awaddr),
      .s_axil_wvalid        (wvalid),
      .s_axil_wready        (wready),
      .s_axil_wdata         (wdata),
      .s_axil_wstrb         (wstrb),
      .s_axil_bvalid        (bvalid),
      .s_axil_bready        (bready),
      .s_axil_bresp         (bresp),
      .s_axil_arvalid       (arvalid),
      .s_axil_arready       (arready),
      .s_axil_araddr        (araddr),
      .s_axil_rvalid        (rvalid),
      .s_axil_rready        (rready),
      .s_axil_rdata         (rdata),
      .s_axil_rresp         (rresp),
      .regs_msix_valid      (msix_valid),
      .regs_msix_write      (msix_write),
      .regs_msix_addr       (msix_addr),
      .regs_msix_wdata      (msix_wdata),
      .regs_msix_wstrb      (msix_wstrb),
      .regs_qctx_valid      (rq_valid),
      .regs_qctx_op         (rq_op),
      .regs_qctx_qid        (rq_qid),
      .regs_qctx_base       (rq_base),
      .regs_qctx_qsize      (rq_qsize),
      .regs_qctx_cqid       (rq_cqid),
      .regs_qctx_prio       (rq_prio),
      .regs_qctx_iv         (rq_iv),
      .regs_qctx_ien        (rq_ien),
      .regs_qctx_thr        (rq_thr),
      .regs_qctx_time       (rq_time),
      .regs_qctx_cd         (rq_cd),
      .regs_qrd_valid       (regs_qrd_valid),
      .regs_qrd_qid         (regs_qrd_qid),
      .regs_sqt_rd_data     (sqt_rd_data),
      .regs_sq_db_valid     (sq_db_valid),
      .regs_sq_db_qid       (sq_db_qid),
      .regs_cq_db_valid     (cq_db_valid),
      .regs_cq_db_qid       (cq_db_qid),
      .regs_cq_db_value     (cq_db_value),
      .regs_fetch_enable    (fetch_enable),
      .regs_arb_wrr         (arb_wrr),
      .regs_ctrl_stop       (ctrl_stop),
      .regs_cc              (regs_cc),
      .regs_fw_evt_valid    (evt_valid),
      .regs_fw_evt_code     (evt_code),
      .regs_fw_shn_normal   (fw_shn_normal),
      .regs_fw_dberr_valid  (dberr_valid),
      .regs_fw_dberr_sq     (dberr_sq),
      .regs_fw_dberr_qid    (dberr_qid),
      .regs_fw_dberr_value  (dberr_value),
      .regs_fw_dberr_reason (dberr_reason),
      .regs_msix_ready      (msix_ready),
      .irq_msix_rsp_valid   (msix_rsp_valid),
      .irq_msix_rsp_rdata   (msix_rsp_rdata),
      .dma_msix_issued      (msix_issued),
      .dma_msix_done        (msix_done),
      .regs_qctx_ready      (rq_ready),
      .qctx_regs_done_valid (rq_done),
      .qctx_regs_done_result(rq_result),
      .regs_qrd_ready       (regs_qrd_ready),
      .qctx_regs_rd_valid   (regs_rd_rsp),
      .qctx_rd_row          (qrow),
      .qctx_sq_valid        (sq_valid),
      .qctx_cq_valid        (cq_valid),
      .qctx_evt_valid       (regs_evt_valid),
      .qctx_evt_op          (regs_evt_op),
      .qctx_evt_qid         (regs_evt_qid),
      .fetch_sqt_rd_valid   (sqt_rd_valid),
      .fetch_sqt_rd_qid     (sqt_rd_qid),
      .regs_cq_db_ready     (cq_db_ready),
      .cpl_cq_db_done_valid (cq_done_valid),
      .cpl_cq_db_done_ok    (cq_done_ok),
      .fw_shutdown_ack      (shutdown_ack || fw_ack),
      .fetch_idle           (fetch_idle),
      .cmd_idle             (cmd_idle),
      .cmd_hw_idle          (cmd_hw_idle),
      .cmd_mbox_taken       (mbox_taken),
      .dma_idle             (dma_idle),
      .cpl_idle             (cpl_idle),
      .cmd_init_done        (init_done),
      .fetch_fatal          (fetch_fatal),
      .dma_fatal            (dma_fatal)
  );

  csh_qctx #(
      .NUM_QUEUES(NQ),
      .NUM_CTX   (256)
  ) u_qctx (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_qctx_ready      (rq_ready),
      .qctx_regs_done_valid (rq_done),
      .qctx_regs_done_result(rq_result),
      .fw_qctx_ready        (fq_ready),
      .qctx_fw_done_valid   (fq_done),
      .qctx_fw_done_result  (fq_result),
      .regs_qrd_ready       (regs_qrd_ready),
      .qctx_regs_rd_valid   (regs_rd_rsp),
      .fetch_qrd_ready      (bg_ready[0]),
      .qctx_fetch_rd_valid  (bg_rsp[0]),
      .cpl_qrd_ready        (bg_ready[1]),
      .qctx_cpl_rd_valid    (bg_rsp[1]),
      .irq_qrd_ready        (bg_ready[2]),
      .qctx_irq_rd_valid    (bg_rsp[2]),
      .qctx_rd_row          (qrow),
      .qctx_sq_valid        (sq_valid),
      .qctx_cq_valid        (cq_valid),
      .qctx_sq_deleting     (sq_deleting),
      .qctx_evt_valid       (qevt_valid),
      .qctx_evt_op          (qevt_op),
      .qctx_evt_qid         (qevt_qid),
      .regs_qctx_valid      (rq_valid),
      .regs_qctx_op         (rq_op),
      .regs_qctx_qid        (rq_qid),
      .regs_qctx_base       (rq_base),
      .regs_qctx_qsize      (rq_qsize),
      .regs_qctx_cqid       (rq_cqid),
      .regs_qctx_prio       (rq_prio),
      .regs_qctx_iv         (rq_iv),
      .regs_qctx_ien        (rq_ien),
      .regs_qctx_thr        (rq_thr),
      .regs_qctx_time       (rq_time),
      .regs_qctx_cd         (rq_cd),
      .fw_qctx_valid        (fq_valid),
      .fw_qctx_op           (fq_op),
      .fw_qctx_qid          (fq_qid),
      .fw_qctx_base         (fq_base),
      .fw_qctx_qsize        (fq_qsize),
      .fw_qctx_cqid         (fq_cqid),
      .fw_qctx_prio         (2'd2),
      .fw_qctx_iv           (6'd1),
      .fw_qctx_ien          (1'b1),
      .fw_qctx_thr          (8'd0),
      .fw_qctx_time         (8'd0),
      .fw_qctx_cd           (1'b0),
      .regs_qrd_valid       (regs_qrd_valid),
      .regs_qrd_qid         (regs_qrd_qid),
      .fetch_qrd_valid      (bg_valid[0]),
      .fetch_qrd_qid        (bg_qid[0]),
      .cpl_qrd_valid        (bg_valid[1]),
      .cpl_qrd_qid          (bg_qid[1]),
      .irq_qrd_valid        (bg_valid[2]),
      .irq_qrd_qid          (bg_qid[2]),
      .fetch_sq_idle        (fetch_sq_idle)
  );

  // ----------------------------------------------------------------------------
  // Firmware event block
  // ----------------------------------------------------------------------------
  // The block of csh_fw that refuses or passes on SHN_ACK, on a plain write
  // strobe. The mailbox is reduced to its held flag.
  localparam bit [11:0] FW_HWSTAT = 12'h004;
  localparam bit [11:0] FW_EVT_STATUS = 12'h010;
  localparam bit [11:0] FW_SHN_ACK = 12'h018;
  localparam int FW_EV_SHN_NORMAL = 8;

  logic                fwb_wr;
  logic [        11:0] fwb_addr;
  logic [        31:0] fwb_wdata;
  logic [        31:0] fwb_rdata;
  logic                fwb_held;
  logic                fw_irq;
  logic                fw_abort_all;

  csh_fw_evt u_fw_evt (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fw_bus_addr         (fwb_addr[11:2]),
      .fw_bus_wdata        (fwb_wdata),
      .fw_bus_wr           (fwb_wr),
      .fw_evt_rdata        (fwb_rdata),
      .fw_evt_mbox         (fwb_held),
      .fw_evt_mbox_held    (fwb_held),
      .fw_evt_dmaret       (1'b0),
      .fw_evt_qop_done     (1'b0),
      .fw_evt_abort        (1'b0),
      .fw_evt_abort_all    (fw_abort_all),
      .fw_irq              (fw_irq),
      .fw_shutdown_ack     (fw_ack),
      .regs_fw_evt_valid   (evt_valid),
      .regs_fw_evt_code    (evt_code),
      .regs_fw_shn_normal  (fw_shn_normal),
      .regs_fw_dberr_valid (dberr_valid),
      .regs_fw_dberr_sq    (dberr_sq),
      .regs_fw_dberr_qid   (dberr_qid),
      .regs_fw_dberr_value (dberr_value),
      .regs_fw_dberr_reason(dberr_reason),
      .cmd_fw_stray_valid  (1'b0),
      .dma_err_valid       (1'b0),
      .dma_err_kind        (3'd0),
      .dma_err_addr        (64'd0),
      .dma_err_ctx         (8'd0),
      .dma_err_resp        (2'd0)
  );

  // ----------------------------------------------------------------------------
  // Monitors
  // ----------------------------------------------------------------------------
  typedef struct {
    bit        sq;
    bit [5:0]  qid;
    bit [31:0] value;
    int        reason;
  } db_result_t;

  bit         [2:0] events         [$];
  db_result_t       db_results     [$];
  bit         [2:0] qctx_events    [$];
  bit         [5:0] qctx_event_qids[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (evt_valid) events.push_back(evt_code);
      if (qevt_valid) begin
        qctx_events.push_back(qevt_op);
        qctx_event_qids.push_back(qevt_qid);
      end
      // A CQ head doorbell counts as stored when the completion engine model
      // accepts it, and a refusal comes back as a firmware report
      if (sq_db_valid || (cq_done_valid && cq_done_ok) || dberr_valid) begin
        db_result_t r;
        r.sq     = sq_db_valid ? 1'b1 : dberr_valid ? dberr_sq : 1'b0;
        r.qid    = sq_db_valid ? sq_db_qid : dberr_valid ? dberr_qid : cpl_qid;
        r.value  = dberr_value;
        r.reason = dberr_valid ? int'(dberr_reason) : DB_OK;
        db_results.push_back(r);
      end
    end
  end

  task automatic expect_no_events(string where);
    repeat (6) @(posedge clk);
    if (events.size() != 0)
      fail($sformatf("%s: %0d unexpected controller events", where, events.size()));
    events.delete();
  endtask

  task automatic wait_events(int count, string where);
    for (int n = 0; n < 400 && events.size() < count; n++) @(posedge clk);
    if (events.size() < count) fail($sformatf("%s: only %0d events", where, events.size()));
  endtask

  task automatic expect_events(bit [2:0] want[$], string where);
    repeat (6) @(posedge clk);
    if (events.size() != want.size()) begin
      fail($sformatf("%s: %0d controller events, expected %0d", where, events.size(), want.size()));
    end else begin
      for (int i = 0; i < want.size(); i++) begin
        if (events[i] != want[i]) begin
          fail($sformatf("%s: event %0d is %0d, expected %0d", where, i, events[i], want[i]));
        end
      end
    end
    events.delete();
  endtask

  // ----------------------------------------------------------------------------
  // MSI-X responder and message counters
  // ----------------------------------------------------------------------------
  // The table is a plain word store here, the interrupt unit's own behaviour
  // is tested elsewhere
  bit [31:0] msix_store           [int];
  int        msix_wait;
  bit [31:0] msix_answer;
  int        msix_forwarded = 0;
  bit        msix_expect_write;
  bit [12:0] msix_expect_addr;
  bit [31:0] msix_expect_data;
  bit [ 3:0] msix_expect_strb;
  bit        msix_checking = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      msix_ready     <= 1'b0;
      msix_rsp_valid <= 1'b0;
      msix_wait      <= 0;
    end else begin
      msix_rsp_valid <= 1'b0;
      msix_ready     <= fast_host ? 1'b1 : 1'($urandom_range(0, 2) != 0);
      if (msix_valid && msix_ready) begin
        int key;
        key = int'(msix_addr[12:2]);
        msix_forwarded++;
        if (msix_checking && (msix_write != msix_expect_write || msix_addr != msix_expect_addr ||
            (msix_write && (msix_wdata != msix_expect_data || msix_wstrb != msix_expect_strb)))) begin
          fail($sformatf(
               "MSI-X request write %0d addr %h data %h strb %h not as sent",
               msix_write,
               msix_addr,
               msix_wdata,
               msix_wstrb
               ));
        end
        if (msix_write) begin
          bit [31:0] old;
          old = msix_store.exists(key) ? msix_store[key] : 32'h0;
          for (int b = 0; b < 4; b++) begin
            if (msix_wstrb[b]) old[8*b+:8] = msix_wdata[8*b+:8];
          end
          msix_store[key] = old;
        end else begin
          msix_answer = msix_store.exists(key) ? msix_store[key] : 32'h0;
        end
        msix_wait <= $urandom_range(1, 8);
      end else if (msix_wait == 1) begin
        msix_rsp_valid <= 1'b1;
        msix_rsp_rdata <= msix_answer;
        msix_wait      <= 0;
      end else if (msix_wait > 1) begin
        msix_wait <= msix_wait - 1;
      end
    end
  end

  // Messages issued by the DMA engine complete after a random delay
  bit msix_traffic = 1'b0;
  int reads_held = 0;
  int msix_lag = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      msix_issued <= 8'd0;
      msix_done   <= 8'd0;
    end else begin
      if (msix_traffic && $urandom_range(0, 9) == 0) msix_issued <= msix_issued + 1'b1;
      if (msix_done != msix_issued && $urandom_range(0, msix_lag) == 0) begin
        msix_done <= msix_done + 1'b1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Background readers on the shared row port
  // ----------------------------------------------------------------------------
  bit         bg_on = 1'b1;
  bit         probe_req = 1'b0;
  bit         probe_wait = 1'b0;
  bit         probe_done = 1'b0;
  bit [255:0] probe_row;

  always @(posedge clk or negedge rst_n) begin
    if (probe_wait && bg_rsp[0]) begin
      probe_row  = qrow;
      probe_wait = 1'b0;
      probe_done = 1'b1;
    end
    for (int c = 0; c < 3; c++) begin
      if (!rst_n) begin
        bg_valid[c] <= 1'b0;
        bg_qid[c]   <= '0;
      end else if (!bg_valid[c] || bg_ready[c]) begin
        if (c == 0 && bg_valid[0] && bg_ready[0] && probe_req) begin
          probe_req  = 1'b0;
          probe_wait = 1'b1;
        end
        if (c == 0 && probe_req) begin
          bg_valid[0] <= 1'b1;
          bg_qid[0]   <= 6'd0;
        end else begin
          bg_valid[c] <= bg_on && ($urandom_range(0, 3) != 0);
          bg_qid[c]   <= 6'($urandom_range(0, NQ - 1));
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // BAR0 host
  // ----------------------------------------------------------------------------
  task automatic bar_write(bit [13:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    int order;
    order = fast_host ? 2 : $urandom_range(0, 2);
    fork
      begin
        if (order == 1) repeat ($urandom_range(1, 3)) @(posedge clk);
        awvalid <= 1'b1;
        awaddr  <= addr;
        do @(posedge clk); while (!awready);
        awvalid <= 1'b0;
      end
      begin
        if (order == 0) repeat ($urandom_range(1, 3)) @(posedge clk);
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
        do @(posedge clk); while (!wready);
        wvalid <= 1'b0;
      end
    join
    forever begin
      bready <= fast_host ? 1'b1 : 1'($urandom_range(0, 2) != 0);
      @(posedge clk);
      if (bvalid && bready) break;
    end
    last_b_cycle = cycle;
    bready <= 1'b0;
    if (bresp != 2'b00) fail($sformatf("write %h answered %0d", addr, bresp));
  endtask

  task automatic bar_read(bit [13:0] addr, output bit [31:0] data);
    bit [7:0] owed;
    bit [7:0] base;
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!arready);
    owed = msix_issued - msix_done;
    base = msix_done;
    if (owed != 0) reads_held++;
    arvalid <= 1'b0;
    forever begin
      rready <= fast_host ? 1'b1 : 1'($urandom_range(0, 2) != 0);
      @(posedge clk);
      if (rvalid && rready) break;
    end
    if (8'(msix_done - base) < owed) begin
      fail($sformatf(
           "read %h answered with %0d MSI-X writes still owed", addr, owed - 8'(msix_done - base)));
    end
    rready <= 1'b0;
    data = rdata;
    if (rresp != 2'b00) fail($sformatf("read %h answered %0d", addr, rresp));
  endtask

  task automatic read_expect(bit [13:0] addr, bit [31:0] want, string what);
    bit [31:0] got;
    bar_read(addr, got);
    if (got !== want) fail($sformatf("%s: read %h gave %h, expected %h", what, addr, got, want));
  endtask

  function automatic bit [31:0] csts_word(bit rdy, bit cfs, bit [1:0] shst);
    return {28'd0, shst, cfs, rdy};
  endfunction

  // ----------------------------------------------------------------------------
  // Register model
  // ----------------------------------------------------------------------------
  bit [31:0] model_cc;
  bit [31:0] model_aqa;
  bit [63:0] model_asq;
  bit [63:0] model_acq;
  bit [31:0] model_intm;

  function automatic void model_reset();
    model_cc   = '0;
    model_aqa  = '0;
    model_asq  = '0;
    model_acq  = '0;
    model_intm = '0;
  endfunction

  function automatic void model_write(bit [13:0] addr, bit [31:0] data, bit [3:0] strb);
    if (strb != 4'hF) return;
    case (addr)
      A_CC: begin
        bit [31:0] keep;
        keep     = model_cc;
        model_cc = data & 32'h00FF_FFF1;
        if (keep[0]) begin
          model_cc[13:4] = keep[13:4];
        end
      end
      A_AQA:    model_aqa = data & 32'h0FFF_0FFF;
      A_ASQ:    model_asq[31:0] = data & 32'hFFFF_F000;
      A_ASQ_HI: model_asq[63:32] = data;
      A_ACQ:    model_acq[31:0] = data & 32'hFFFF_F000;
      A_ACQ_HI: model_acq[63:32] = data;
      A_INTMS:  model_intm = model_intm | data;
      A_INTMC:  model_intm = model_intm & ~data;
      default:  ;
    endcase
  endfunction

  task automatic reg_write(bit [13:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bar_write(addr, data, strb);
    model_write(addr, data, strb);
  endtask

  task automatic check_registers(string where);
    read_expect(A_CAP, CAP_LO_VAL, where);
    read_expect(A_CAP_HI, CAP_HI_VAL, where);
    read_expect(A_VS, VS_VAL, where);
    read_expect(A_INTMS, model_intm, where);
    read_expect(A_INTMC, model_intm, where);
    read_expect(A_CC, model_cc, where);
    if (regs_cc != model_cc)
      fail($sformatf("%s: CC copy %h, expected %h", where, regs_cc, model_cc));
    read_expect(A_NSSR, 32'h0, where);
    read_expect(A_AQA, model_aqa, where);
    read_expect(A_ASQ, model_asq[31:0], where);
    read_expect(A_ASQ_HI, model_asq[63:32], where);
    read_expect(A_ACQ, model_acq[31:0], where);
    read_expect(A_ACQ_HI, model_acq[63:32], where);
    read_expect(14'h0018, 32'h0, where);
    read_expect(14'h0040, 32'h0, where);
    read_expect(14'h0FFC, 32'h0, where);
    read_expect(A_DB, 32'h0, where);
    read_expect(A_DB + 14'h0104, 32'h0, where);
    read_expect(14'h1108, 32'h0, where);
  endtask

  // ----------------------------------------------------------------------------
  // Queue model
  // ----------------------------------------------------------------------------
  bit q_sq_valid     [NQ];
  bit q_cq_valid     [NQ];
  int q_sq_size      [NQ];
  int q_cq_size      [NQ];
  int q_sq_tail      [NQ];
  int q_cq_head      [NQ];
  int q_cq_tail      [NQ];
  bit q_ready_for_sq;

  function automatic void queues_clear();
    for (int q = 0; q < NQ; q++) begin
      q_sq_valid[q] = 1'b0;
      q_cq_valid[q] = 1'b0;
      q_sq_tail[q]  = 0;
      q_cq_head[q]  = 0;
      q_cq_tail[q]  = 0;
    end
  endfunction

  task automatic fw_prim(bit [2:0] op, int qid, int qsize, int cqid, output bit [1:0] result);
    fq_valid <= 1'b1;
    fq_op    <= op;
    fq_qid   <= 6'(qid);
    fq_base  <= {$urandom, $urandom};
    fq_qsize <= 12'(qsize);
    fq_cqid  <= 6'(cqid);
    do @(posedge clk); while (!fq_ready);
    fq_valid <= 1'b0;
    do @(posedge clk); while (!fq_done);
    result = fq_result;
  endtask

  task automatic create_pair(int qid, int sq_entries, int cq_entries);
    bit [1:0] result;
    fw_prim(OP_CREATE_CQ, qid, cq_entries - 1, 0, result);
    if (result != 0) fail($sformatf("CREATE_CQ %0d refused", qid));
    fw_prim(OP_CREATE_SQ, qid, sq_entries - 1, qid, result);
    if (result != 0) fail($sformatf("CREATE_SQ %0d refused", qid));
    @(posedge clk);
    q_sq_valid[qid] = 1'b1;
    q_cq_valid[qid] = 1'b1;
    q_sq_size[qid]  = sq_entries;
    q_cq_size[qid]  = cq_entries;
    q_sq_tail[qid]  = 0;
    q_cq_head[qid]  = 0;
    q_cq_tail[qid]  = 0;
  endtask

  // Expected outcome of a doorbell write, from the rules as written
  function automatic int db_expect(bit sq, int q, bit [31:0] value);
    int n;
    n = int'(value[15:0]);
    if (sq) begin
      if (!q_sq_valid[q]) return DB_ABSENT;
      if (!q_ready_for_sq) return DB_NOT_READY;
      if (n >= q_sq_size[q]) return DB_SIZE;
      return DB_OK;
    end
    if (!q_cq_valid[q]) return DB_ABSENT;
    if (n >= q_cq_size[q]) return DB_SIZE;
    if (!cpl_accepts(q, n)) return DB_BEYOND;
    return DB_OK;
  endfunction

  // The completion engine's check of a CQ head against the entries it posted
  function automatic bit cpl_accepts(int q, int n);
    if (cpl_refuse_all) return 1'b0;
    return ((n - q_cq_head[q] + q_cq_size[q]) % q_cq_size[q]) <=
           ((q_cq_tail[q] - q_cq_head[q] + q_cq_size[q]) % q_cq_size[q]);
  endfunction

  task automatic doorbell(bit sq, int q, bit [31:0] value);
    int         want;
    int         sent_before;
    bit         to_cpl;
    db_result_t r;
    want           = db_expect(sq, q, value);
    to_cpl         = !sq && q_cq_valid[q] && (int'(value[15:0]) < q_cq_size[q]);
    sent_before    = cpl_received;
    cpl_expect_qid = 6'(q);
    cpl_expect_val = PTR_W'(value);
    if (sq && want == DB_OK) tail_expect_write(q, value);
    bar_write(A_DB + 14'(8 * q + (sq ? 0 : 4)), value);
    if (cpl_received - sent_before != int'(to_cpl)) begin
      fail($sformatf("CQ doorbell %0d value %h reached the completion engine %0d times",
                     q, value, cpl_received - sent_before));
    end
    if (to_cpl && last_b_cycle <= cpl_verdict_cycle) begin
      fail($sformatf("CQ doorbell %0d answered on BAR0 before its verdict", q));
    end
    repeat (2) @(posedge clk);
    if (db_results.size() != 1) begin
      fail(
          $sformatf(
          "doorbell %s %0d value %h gave %0d results", sq ? "SQ" : "CQ", q, value, db_results.size()
          ));
      db_results.delete();
      return;
    end
    r = db_results.pop_front();
    if (r.reason != want || r.qid != 6'(q) || r.sq != sq ||
        (want != DB_OK && r.value != value)) begin
      fail($sformatf(
           "doorbell %s %0d value %h: result %0d qid %0d, expected %0d",
           sq ? "SQ" : "CQ",
           q,
           value,
           r.reason,
           r.qid,
           want
           ));
    end
    if (want == DB_OK) begin
      if (sq) q_sq_tail[q] = int'(value[11:0]);
      else q_cq_head[q] = int'(value[11:0]);
    end
    if (sq && q_sq_valid[q]) check_tail(q);
  endtask

  // ----------------------------------------------------------------------------
  // Completion engine model
  // ----------------------------------------------------------------------------
  // Takes CQ head doorbells with random stalls and answers after a random
  // delay, in the transfer cycle itself when the delay is 0
  typedef enum {
    CPL_IDLE,
    CPL_OFFER,
    CPL_WAIT
  } cpl_state_t;

  cpl_state_t cpl_state;
  int         cpl_delay;
  int         cpl_delay_min = 0;
  int         cpl_delay_max = 6;
  bit         cpl_refuse_all = 1'b0;
  bit         cpl_ok;
  int         cpl_received = 0;
  int         cpl_same_cycle = 0;
  longint     cpl_verdict_cycle = 0;
  bit [5:0]   cpl_expect_qid;
  bit [PTR_W-1:0] cpl_expect_val;

  always @(posedge clk) begin
    if (!rst_n) begin
      cq_db_ready   <= 1'b0;
      cq_done_valid <= 1'b0;
      cq_done_ok    <= 1'b0;
      cpl_state = CPL_IDLE;
    end else begin
      cq_done_valid <= 1'b0;
      if (cq_done_valid) cpl_verdict_cycle = cycle;
      case (cpl_state)
        CPL_IDLE: begin
          if (cq_db_valid && (fast_host || $urandom_range(0, 2) == 0)) begin
            if (cq_db_qid != cpl_expect_qid || cq_db_value != cpl_expect_val) begin
              fail($sformatf("CQ doorbell %0d value %h sent, written %0d value %h", cq_db_qid,
                             cq_db_value, cpl_expect_qid, cpl_expect_val));
            end
            if (int'(cq_db_value) >= q_cq_size[int'(cq_db_qid)]) begin
              fail($sformatf("CQ doorbell %0d value %h sent past the size check", cq_db_qid,
                             cq_db_value));
            end
            cpl_ok      = cpl_accepts(int'(cq_db_qid), int'(cq_db_value));
            cpl_qid     <= cq_db_qid;
            cpl_delay   = $urandom_range(cpl_delay_min, cpl_delay_max);
            cq_db_ready <= 1'b1;
            if (cpl_delay == 0) begin
              cq_done_valid <= 1'b1;
              cq_done_ok    <= cpl_ok;
            end
            cpl_state = CPL_OFFER;
          end
        end

        CPL_OFFER: begin
          if (!cq_db_valid) fail("CQ doorbell valid dropped before the transfer");
          cpl_received++;
          if (cpl_delay == 0) cpl_same_cycle++;
          cq_db_ready <= 1'b0;
          if (cpl_delay == 0) begin
            cpl_state = CPL_IDLE;
          end else if (cpl_delay == 1) begin
            cq_done_valid <= 1'b1;
            cq_done_ok    <= cpl_ok;
            cpl_state = CPL_IDLE;
          end else begin
            cpl_delay = cpl_delay - 1;
            cpl_state = CPL_WAIT;
          end
        end

        default: begin
          if (cq_db_valid) fail("second CQ doorbell before the verdict");
          cpl_delay = cpl_delay - 1;
          if (cpl_delay == 0) begin
            cq_done_valid <= 1'b1;
            cq_done_ok    <= cpl_ok;
            cpl_state = CPL_IDLE;
          end
        end
      endcase
    end
  end

  // ----------------------------------------------------------------------------
  // Fetch model on the SQ tail read port
  // ----------------------------------------------------------------------------
  // Reads go out at random, in the cycle of every SQ doorbell event for its
  // queue, and in some cycles in which the RAM writes a row, for that row. Each
  // read is checked one cycle later against the tails written by the tests.
  bit [PTR_W-1:0] tail_model        [NQ];
  bit             tail_known        [NQ];
  typedef struct {
    bit [5:0]       qid;
    bit [PTR_W-1:0] value;
  } tail_write_t;

  // Accepted SQ doorbells in BAR0 order, each taken off by its event
  tail_write_t    tail_writes       [$];
  bit             tail_rand_valid;
  bit [      5:0] tail_rand_qid;
  bit             tail_coin;
  bit             tail_probe_req = 1'b0;
  bit [      5:0] tail_probe_qid;
  bit             tail_probe_done = 1'b0;
  bit [PTR_W-1:0] tail_probe_data;
  bit             tail_pend;
  bit             tail_pend_probe;
  bit             tail_pend_check;
  bit             tail_pend_strict;
  bit [PTR_W-1:0] tail_pend_old;
  bit [PTR_W-1:0] tail_pend_new;
  bit [      5:0] tail_pend_qid;
  int             tail_event_reads = 0;
  int             tail_write_reads = 0;
  int             tail_reads = 0;
  bit             tail_port_on = 1'b1;

  // The write enable and address are looked at only to place reads
  wire            tail_wen = u_regs.u_db.regs_tail_wen;
  wire [      5:0] tail_waddr = u_regs.u_db.regs_tail_waddr;

  always @(*) begin
    if (sq_db_valid) begin
      sqt_rd_valid = 1'b1;
      sqt_rd_qid   = sq_db_qid;
    end else if (tail_probe_req) begin
      sqt_rd_valid = 1'b1;
      sqt_rd_qid   = tail_probe_qid;
    end else if (tail_wen && tail_coin) begin
      sqt_rd_valid = 1'b1;
      sqt_rd_qid   = tail_waddr;
    end else begin
      sqt_rd_valid = tail_port_on && tail_rand_valid;
      sqt_rd_qid   = tail_rand_qid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_pend       = 1'b0;
      tail_rand_valid <= 1'b0;
      tail_rand_qid   <= '0;
      tail_coin       <= 1'b0;
      tail_writes.delete();
      for (int q = 0; q < NQ; q++) tail_known[q] = 1'b0;
    end else begin
      // Data of the read issued in the cycle before
      if (tail_pend) begin
        tail_reads++;
        if (tail_pend_probe) begin
          tail_probe_data = sqt_rd_data;
          tail_probe_done = 1'b1;
        end
        if (tail_pend_check && (sqt_rd_data !== tail_pend_old) &&
            (tail_pend_strict || (sqt_rd_data !== tail_pend_new))) begin
          fail($sformatf("SQ %0d tail read gave %0d, expected %0d%s", tail_pend_qid, sqt_rd_data,
                         tail_pend_old, tail_pend_strict ? "" : $sformatf(" or %0d", tail_pend_new)));
        end
      end

      // Read issued in this cycle
      tail_pend = sqt_rd_valid;
      if (sqt_rd_valid) begin
        int q;
        q               = int'(sqt_rd_qid);
        tail_pend_qid   = sqt_rd_qid;
        tail_pend_probe = !sq_db_valid && tail_probe_req;
        if (tail_pend_probe) tail_probe_req = 1'b0;
        tail_pend_check  = tail_known[q];
        tail_pend_strict = 1'b0;
        tail_pend_old    = tail_model[q];
        tail_pend_new    = tail_next(sqt_rd_qid, tail_model[q]);
        if (sq_db_valid && sq_db_qid == sqt_rd_qid) begin
          // A read with the event sees the new tail
          tail_pend_check  = 1'b1;
          tail_pend_strict = 1'b1;
          tail_pend_old    = tail_pend_new;
          tail_event_reads++;
        end else if (tail_wen && tail_waddr == sqt_rd_qid) begin
          // A read beside the write of its row sees the old value
          tail_pend_strict = 1'b1;
          tail_write_reads++;
        end
      end

      // Rows written by doorbells and by Create SQ
      if (sq_db_valid) begin
        if (tail_writes.size() == 0 || tail_writes[0].qid != sq_db_qid) begin
          fail($sformatf("SQ %0d doorbell event with no accepted doorbell", sq_db_qid));
        end else begin
          tail_model[int'(sq_db_qid)] = tail_writes[0].value;
          tail_known[int'(sq_db_qid)] = 1'b1;
          void'(tail_writes.pop_front());
        end
      end
      if (regs_evt_valid && regs_evt_op == OP_CREATE_SQ) begin
        tail_model[int'(regs_evt_qid)] = '0;
        tail_known[int'(regs_evt_qid)] = 1'b1;
      end

      tail_rand_valid <= 1'($urandom_range(0, 1));
      tail_rand_qid   <= 6'($urandom_range(0, NQ - 1));
      tail_coin       <= 1'($urandom_range(0, 1));
    end
  end

  // Extra Create SQ events for the register file alone. The queue context
  // raises Create SQ only in a cycle in which its row port is held, so a
  // doorbell never reaches its tail write then. An armed event is placed in
  // the cycle of the next doorbell tail write instead.
  bit       inject_armed = 1'b0;
  bit [5:0] inject_qid;
  int       inject_count = 0;
  int       stall_count = 0;
  wire      inject_fire = inject_armed && !qevt_valid && u_regs.u_db.regs_db_apply;

  assign regs_evt_valid = qevt_valid || inject_fire;
  assign regs_evt_op    = qevt_valid ? qevt_op : OP_CREATE_SQ;
  assign regs_evt_qid   = qevt_valid ? qevt_qid : inject_qid;

  always @(posedge clk) begin
    if (inject_fire) begin
      inject_armed = 1'b0;
      inject_count++;
    end
    if (rst_n && u_regs.u_db.regs_db_stall) stall_count++;
  end

  function automatic void tail_expect_write(int q, bit [31:0] value);
    tail_write_t w;
    w.qid   = 6'(q);
    w.value = PTR_W'(value);
    tail_writes.push_back(w);
  endfunction

  // Next value the row can take, which is the oldest accepted doorbell of its
  // queue not yet reported
  function automatic bit [PTR_W-1:0] tail_next(bit [5:0] qid, bit [PTR_W-1:0] current);
    foreach (tail_writes[i]) if (tail_writes[i].qid == qid) return tail_writes[i].value;
    return current;
  endfunction

  task automatic probe_tail(int q, output bit [PTR_W-1:0] value);
    tail_probe_done = 1'b0;
    tail_probe_qid  = 6'(q);
    tail_probe_req  = 1'b1;
    do @(posedge clk); while (!tail_probe_done);
    tail_probe_done = 1'b0;
    value           = tail_probe_data;
  endtask

  task automatic check_tail(int q);
    bit [PTR_W-1:0] got;
    probe_tail(q, got);
    if (int'(got) != q_sq_tail[q]) fail($sformatf("SQ %0d tail %0d, expected %0d", q, got, q_sq_tail[q]));
  endtask

  task automatic check_pointers();
    for (int q = 0; q < NQ; q++) begin
      if (q_sq_valid[q]) check_tail(q);
    end
  endtask

  // ----------------------------------------------------------------------------
  // Controller helpers
  // ----------------------------------------------------------------------------
  task automatic set_idle(bit value);
    fetch_idle  <= value;
    cmd_idle    <= value;
    cmd_hw_idle <= value;
    dma_idle    <= value;
    cpl_idle    <= value;
  endtask

  task automatic wait_csts(bit [31:0] want, int limit, string what);
    bit [31:0] got;
    for (int n = 0; n < limit; n++) begin
      bar_read(A_CSTS, got);
      if (got == want) return;
    end
    fail($sformatf("%s: CSTS %h, expected %h", what, got, want));
  endtask

  // Admin queue sizes are random, so every test exercises other wraps
  task automatic enable_controller(int sq_entries, int cq_entries, bit wrr);
    bit [63:0] asq;
    bit [63:0] acq;
    asq = {$urandom, $urandom} & 64'hFFFF_FFFF_FFFF_F000;
    acq = {$urandom, $urandom} & 64'hFFFF_FFFF_FFFF_F000;
    reg_write(A_AQA, {4'd0, 12'(cq_entries - 1), 4'd0, 12'(sq_entries - 1)});
    reg_write(A_ASQ, asq[31:0]);
    reg_write(A_ASQ_HI, asq[63:32]);
    reg_write(A_ACQ, acq[31:0]);
    reg_write(A_ACQ_HI, acq[63:32]);
    reg_write(A_CC, {8'd0, 4'd4, 4'd6, 2'd0, 3'(wrr), 4'd0, 3'd0, 3'd0, 1'b1});
    wait_csts(csts_word(1'b1, 1'b0, 2'b00), 40, "enable");
    repeat (2) @(posedge clk);
    if (!fetch_enable) fail("fetching not enabled after RDY");
    if (arb_wrr != wrr) fail("arbitration mode does not follow CC.AMS");
    if (!sq_valid[0] || !cq_valid[0]) fail("admin queues not valid after enable");
    q_sq_valid[0]  = 1'b1;
    q_cq_valid[0]  = 1'b1;
    q_sq_size[0]   = sq_entries;
    q_cq_size[0]   = cq_entries;
    q_sq_tail[0]   = 0;
    q_cq_head[0]   = 0;
    q_cq_tail[0]   = 0;
    q_ready_for_sq = 1'b1;
    check_admin_row(asq, acq, sq_entries, cq_entries);
  endtask

  // Admin row read back through the shared port, as the fetch unit sees it
  task automatic check_admin_row(bit [63:0] asq, bit [63:0] acq, int sq_entries, int cq_entries);
    bit [255:0] row;
    bg_on = 1'b0;
    repeat (6) @(posedge clk);
    probe_done = 1'b0;
    probe_req  = 1'b1;
    do @(posedge clk); while (!probe_done);
    row   = probe_row;
    bg_on = 1'b1;
    if (row[51:0] != asq[63:12] || row[63:52] != 12'(sq_entries - 1) || row[69:64] != 6'd0) begin
      fail($sformatf("admin SQ row %h", row[71:0]));
    end
    if (row[123:72] != acq[63:12] || row[135:124] != 12'(cq_entries - 1) ||
        row[141:136] != 6'd0 || row[142] != 1'b1) begin
      fail($sformatf("admin CQ row %h", row[159:72]));
    end
  endtask

  task automatic disable_controller(string what);
    bit [31:0] cc;
    cc = model_cc & ~32'h1;
    reg_write(A_CC, cc);
  endtask

  // Idle inputs fall one at a time so the drain never sees them together
  // until the testbench lets it
  task automatic busy_for(int cycles);
    for (int n = 0; n < cycles; n++) begin
      int which;
      which = $urandom_range(0, 4);
      fetch_idle  <= (which != 0);
      cmd_idle    <= (which != 1) && (which != 2);
      cmd_hw_idle <= (which != 1) && (which != 2);
      dma_idle    <= (which != 3);
      cpl_idle    <= (which != 4);
      @(posedge clk);
      if (fetch_enable) fail("fetching enabled during a drain");
    end
  endtask

  // ----------------------------------------------------------------------------
  // Tests
  // ----------------------------------------------------------------------------
  task automatic test_enable();
    bit [31:0] value;
    // Registers and their rules
    check_registers("reset values");
    read_expect(A_CSTS, 32'h0, "CSTS after reset");
    reg_write(A_AQA, 32'hFFFF_FFFF);
    reg_write(A_ASQ, 32'hFFFF_FFFF);
    reg_write(A_ASQ_HI, 32'h1234_5678);
    reg_write(A_ACQ, 32'hABCD_E123);
    reg_write(A_ACQ_HI, 32'h8765_4321);
    reg_write(A_INTMS, 32'h0000_F0F0);
    reg_write(A_INTMC, 32'h0000_3030);
    reg_write(A_CC, 32'hFF00_3870);
    reg_write(A_AQA, 32'h0000_0000, 4'h3);
    reg_write(A_CC, 32'h0000_0001, 4'h1);
    reg_write(A_CAP, 32'h0);
    reg_write(A_VS, 32'h0);
    reg_write(A_CSTS, 32'hF);
    reg_write(A_NSSR, 32'h4E56_4D65);
    reg_write(14'h0044, 32'h1);
    check_registers("register rules");
    read_expect(A_CSTS, 32'h0, "CSTS after writes");
    if (events.size() != 0) fail("controller event while disabled");

    // Bad configuration
    reg_write(A_CC, 32'h0000_0080);
    reg_write(A_CC, 32'h0000_0081);
    wait_csts(csts_word(1'b0, 1'b1, 2'b00), 20, "bad MPS");
    expect_events('{EVT_BAD_CONFIG}, "bad MPS");
    if (fetch_enable) fail("fetching enabled after a bad configuration");
    disable_controller("bad MPS");
    wait_csts(csts_word(1'b0, 1'b0, 2'b00), 20, "disable after bad MPS");
    expect_events('{EVT_DISABLE, EVT_DISABLED}, "disable after bad MPS");

    reg_write(A_CC, 32'h0000_1000);
    reg_write(A_CC, 32'h0000_1001);
    wait_csts(csts_word(1'b0, 1'b1, 2'b00), 20, "bad AMS");
    disable_controller("bad AMS");
    wait_csts(csts_word(1'b0, 1'b0, 2'b00), 20, "disable after bad AMS");
    reg_write(A_CC, 32'h0000_0010);
    reg_write(A_CC, 32'h0000_0011);
    wait_csts(csts_word(1'b0, 1'b1, 2'b00), 20, "bad CSS");
    disable_controller("bad CSS");
    wait_csts(csts_word(1'b0, 1'b0, 2'b00), 20, "disable after bad CSS");
    events.delete();

    // Good configuration, with initialisation still running
    qctx_events.delete();
    qctx_event_qids.delete();
    init_done <= 1'b0;
    reg_write(A_CC, 32'h0);
    fork
      begin
        repeat (60) @(posedge clk);
        init_done <= 1'b1;
      end
    join_none
    enable_controller($urandom_range(2, 4096), $urandom_range(2, 4096), 1'b1);
    expect_events('{EVT_ENABLE}, "enable");
    if (qctx_events.size() != 2 || qctx_events[0] != OP_CREATE_CQ || qctx_events[1] != OP_CREATE_SQ ||
        qctx_event_qids[0] != 0 || qctx_event_qids[1] != 0) begin
      fail("admin pair not created CQ first then SQ");
    end
    qctx_events.delete();
    qctx_event_qids.delete();
    reg_write(A_CC, model_cc | 32'h0000_0080);
    read_expect(A_CC, model_cc, "CC fields locked while enabled");
    check_registers("enabled");

    // Disable and enable again
    disable_controller("disable");
    wait_csts(csts_word(1'b0, 1'b0, 2'b00), 40, "disable");
    expect_events('{EVT_DISABLE, EVT_DISABLED}, "disable");
    if (sq_valid != '0 || cq_valid != '0) fail("queues valid after disable");
    queues_clear();
    reg_write(A_CC, 32'h0);
    enable_controller($urandom_range(2, 64), $urandom_range(2, 64), 1'b0);
    expect_events('{EVT_ENABLE}, "second enable");
  endtask

  task automatic random_doorbells(int count);
    for (int n = 0; n < count; n++) begin
      int        kind;
      int        q;
      bit        sq;
      bit [31:0] value;
      kind = $urandom_range(0, 99);
      q    = ($urandom_range(0, 9) == 0) ? $urandom_range(0, NQ - 1) : $urandom_range(0, 5);
      sq   = 1'($urandom);
      if (!sq && q_cq_valid[q] && $urandom_range(0, 3) == 0) begin
        // The completion engine posts a few entries
        int room;
        room         = (q_cq_head[q] - q_cq_tail[q] - 1 + q_cq_size[q]) % q_cq_size[q];
        q_cq_tail[q] = (q_cq_tail[q] + $urandom_range(0, room)) % q_cq_size[q];
        @(posedge clk);
      end
      if (kind < 10) begin
        value = $urandom;
      end else if (kind < 20) begin
        value = 32'($urandom_range(0, 4096));
      end else if (sq && q_sq_valid[q]) begin
        value = 32'($urandom_range(0, q_sq_size[q] - 1));
      end else if (!sq && q_cq_valid[q]) begin
        value = 32'((q_cq_head[q] + $urandom_range(0, 4)) % q_cq_size[q]);
        if (kind < 60) begin
          int span;
          span  = (q_cq_tail[q] - q_cq_head[q] + q_cq_size[q]) % q_cq_size[q];
          value = 32'((q_cq_head[q] + $urandom_range(0, span)) % q_cq_size[q]);
        end
      end else begin
        value = 32'($urandom_range(0, 8));
      end
      if (kind >= 95) value[31:16] = 16'($urandom);
      doorbell(sq, q, value);
    end
  endtask

  task automatic test_doorbell();
    bit [31:0] value;
    enable_controller(2, $urandom_range(2, 16), 1'b0);
    create_pair(1, 2, 2);
    create_pair(2, $urandom_range(2, 64), $urandom_range(2, 64));
    create_pair(3, 4096, 4096);
    create_pair(4, $urandom_range(2, 8), $urandom_range(2, 8));
    events.delete();

    // Directed cases
    doorbell(1'b1, 1, 32'd1);
    doorbell(1'b1, 1, 32'd2);
    doorbell(1'b1, 1, 32'd0);
    doorbell(1'b1, 7, 32'd0);
    doorbell(1'b0, 7, 32'd0);
    doorbell(1'b0, 1, 32'd1);
    q_cq_tail[1] = 1;
    @(posedge clk);
    doorbell(1'b0, 1, 32'd1);
    doorbell(1'b0, 1, 32'd0);
    doorbell(1'b1, 3, 32'd4095);
    doorbell(1'b1, 3, 32'd4096);
    doorbell(1'b1, 3, 32'h0001_0005);

    // A partial write and a write beyond the last queue change nothing
    bar_write(A_DB + 14'd8, 32'd0, 4'h7);
    bar_write(A_DB + 14'h0108, 32'd1);
    bar_write(A_DB + 14'h0FFC, 32'd1);
    repeat (3) @(posedge clk);
    if (db_results.size() != 0) fail("ignored doorbell writes gave a result");
    db_results.delete();
    check_pointers();

    random_doorbells(600);

    // Doorbells of a deleted queue and of a queue created again
    begin
      bit [1:0] result;
      fw_prim(OP_DELETE_SQ, 4, 0, 0, result);
      q_sq_valid[4] = 1'b0;
      doorbell(1'b1, 4, 32'd1);
      fw_prim(OP_DELETE_CQ, 4, 0, 0, result);
      q_cq_valid[4] = 1'b0;
      doorbell(1'b0, 4, 32'd0);
      create_pair(4, 8, 8);
      check_pointers();
      doorbell(1'b1, 4, 32'd7);
    end
    random_doorbells(200);
    if (events.size() != 0) fail("controller event during doorbell traffic");
  endtask

  // Back-to-back doorbell writes with a host that never waits
  task automatic test_throughput();
    int     writes;
    longint first;
    longint last;
    int     bcount;
    enable_controller(64, 64, 1'b0);
    for (int q = 1; q <= 8; q++) create_pair(q, 256, 256);
    fast_host = 1'b1;
    writes    = 200;
    bcount    = 0;
    for (int n = 0; n < writes; n++) tail_expect_write(1 + (n % 8), 32'((n / 8 + 1) % 256));
    fork
      begin
        for (int n = 0; n < writes; n++) begin
          awvalid <= 1'b1;
          awaddr  <= A_DB + 14'(8 * (1 + (n % 8)));
          do @(posedge clk); while (!awready);
        end
        awvalid <= 1'b0;
      end
      begin
        for (int n = 0; n < writes; n++) begin
          wvalid <= 1'b1;
          wdata  <= 32'((n / 8 + 1) % 256);
          wstrb  <= 4'hF;
          do @(posedge clk); while (!wready);
        end
        wvalid <= 1'b0;
      end
      begin
        bready <= 1'b1;
        while (bcount < writes) begin
          @(posedge clk);
          if (bvalid) begin
            if (bcount == 0) first = cycle;
            last = cycle;
            bcount++;
          end
        end
        bready <= 1'b0;
      end
    join
    fast_host = 1'b0;
    repeat (3) @(posedge clk);
    begin
      real per_write;
      int  accepted;
      per_write = real'(last - first) / real'(writes - 1);
      accepted  = 0;
      foreach (db_results[i]) if (db_results[i].reason == DB_OK) accepted++;
      $display("INFO  %0d doorbell writes, %0.2f cycles each", writes, per_write);
      if (per_write >= 16.0) fail($sformatf("doorbell writes take %0.2f cycles", per_write));
      if (accepted != writes) fail($sformatf("%0d of %0d doorbells accepted", accepted, writes));
      for (int q = 1; q <= 8; q++) begin
        q_sq_tail[q] = ((writes - q) / 8 + 1) % 256;
        check_tail(q);
      end
    end
    db_results.delete();
  endtask

  task automatic test_disable();
    enable_controller(16, 16, 1'b0);
    create_pair(1, 8, 8);
    events.delete();
    set_idle(1'b0);
    disable_controller("disable");
    repeat (2) @(posedge clk);
    fork
      busy_for(80);
      begin
        repeat (4) begin
          read_expect(A_CSTS, csts_word(1'b1, 1'b0, 2'b00), "RDY held during the drain");
        end
      end
    join
    if (!ctrl_stop) fail("stop not asserted during the drain");
    if (!sq_valid[1]) fail("queues invalid before the drain ended");
    // EN set again before the drain ends starts an enable afterwards
    reg_write(A_CC, model_cc | 32'h1);
    busy_for(20);
    read_expect(A_CSTS, csts_word(1'b1, 1'b0, 2'b00), "RDY held with EN set again");
    set_idle(1'b1);
    wait_events(3, "enable after the disable");
    read_expect(A_CSTS, csts_word(1'b1, 1'b0, 2'b00), "enable after the disable");
    expect_events('{EVT_DISABLE, EVT_DISABLED, EVT_ENABLE}, "disable then enable");
    if (ctrl_stop) fail("stop held after the drain");
    if (sq_valid[1] || cq_valid[1]) fail("I/O queue survived the disable");
    queues_clear();
    q_sq_valid[0] = 1'b1;
    q_cq_valid[0] = 1'b1;

    // Doorbells during a drain: SQ refused, CQ of a valid queue accepted
    create_pair(2, 8, 8);
    q_cq_tail[2] = 3;
    events.delete();
    set_idle(1'b0);
    disable_controller("disable with doorbells");
    q_ready_for_sq = 1'b0;
    repeat (3) @(posedge clk);
    doorbell(1'b1, 2, 32'd1);
    doorbell(1'b0, 2, 32'd2);
    set_idle(1'b1);
    wait_csts(csts_word(1'b0, 1'b0, 2'b00), 40, "disable with doorbells");
    expect_events('{EVT_DISABLE, EVT_DISABLED}, "disable with doorbells");
    queues_clear();
    doorbell(1'b0, 2, 32'd3);
    doorbell(1'b1, 0, 32'd0);
  endtask

  task automatic test_shutdown();
    // Normal shutdown, acknowledge after the drain
    enable_controller(8, 8, 1'b0);
    create_pair(1, 8, 8);
    events.delete();
    set_idle(1'b0);
    reg_write(A_CC, model_cc | 32'h0000_4000);
    wait_csts(csts_word(1'b1, 1'b0, 2'b01), 10, "normal shutdown start");
    expect_events('{EVT_SHN_NORMAL}, "normal shutdown");
    if (fetch_enable || ctrl_stop) fail("normal shutdown: fetch or stop wrong");
    q_ready_for_sq = 1'b0;
    q_cq_tail[1]   = 5;
    doorbell(1'b1, 1, 32'd2);
    doorbell(1'b0, 1, 32'd3);
    // Firmware-held commands do not hold off a normal shutdown
    fetch_idle  <= 1'b1;
    cmd_hw_idle <= 1'b1;
    dma_idle    <= 1'b1;
    cpl_idle    <= 1'b1;
    repeat (20) @(posedge clk);
    read_expect(A_CSTS, csts_word(1'b1, 1'b0, 2'b01), "drained, no acknowledge");
    reg_write(A_CC, model_cc & ~32'h0000_C000 | 32'h0000_8000);
    @(posedge clk);
    shutdown_ack <= 1'b1;
    @(posedge clk);
    shutdown_ack <= 1'b0;
    wait_csts(csts_word(1'b1, 1'b0, 2'b10), 10, "normal shutdown complete");
    if (fetch_enable || ctrl_stop) fail("fetching after a completed shutdown");
    expect_no_events("normal shutdown complete");
    set_idle(1'b1);

    // Disable after the shutdown keeps SHST, the next enable clears it
    disable_controller("disable after shutdown");
    wait_csts(csts_word(1'b0, 1'b0, 2'b10), 40, "disable after shutdown");
    expect_events('{EVT_DISABLE, EVT_DISABLED}, "disable after shutdown");
    queues_clear();
    reg_write(A_CC, 32'h0);
    enable_controller(8, 8, 1'b0);
    expect_events('{EVT_ENABLE}, "enable after shutdown");

    // Abrupt shutdown with an early acknowledge
    set_idle(1'b0);
    reg_write(A_CC, model_cc | 32'h0000_8000);
    wait_csts(csts_word(1'b1, 1'b0, 2'b01), 10, "abrupt shutdown start");
    expect_events('{EVT_SHN_ABRUPT}, "abrupt shutdown");
    if (!ctrl_stop || fetch_enable) fail("abrupt shutdown: stop or fetch wrong");
    shutdown_ack <= 1'b1;
    @(posedge clk);
    shutdown_ack <= 1'b0;
    busy_for(30);
    read_expect(A_CSTS, csts_word(1'b1, 1'b0, 2'b01), "abrupt drain running");
    set_idle(1'b1);
    wait_csts(csts_word(1'b1, 1'b0, 2'b10), 10, "abrupt shutdown complete");
    repeat (2) @(posedge clk);
    if (ctrl_stop || fetch_enable) fail("abrupt shutdown: stop or fetch after the drain");
    if (!sq_valid[0]) fail("abrupt shutdown invalidated the queues");
    disable_controller("disable after abrupt shutdown");
    wait_csts(csts_word(1'b0, 1'b0, 2'b10), 40, "disable after abrupt shutdown");
    expect_events('{EVT_DISABLE, EVT_DISABLED}, "disable after abrupt shutdown");
    queues_clear();

    // Abrupt drain without acknowledge stays at 01b
    reg_write(A_CC, 32'h0);
    enable_controller(8, 8, 1'b0);
    events.delete();
    reg_write(A_CC, model_cc | 32'h0000_8000);
    repeat (20) @(posedge clk);
    read_expect(A_CSTS, csts_word(1'b1, 1'b0, 2'b01), "abrupt drained, no acknowledge");
    if (ctrl_stop) fail("stop held after the abrupt drain");
    shutdown_ack <= 1'b1;
    @(posedge clk);
    shutdown_ack <= 1'b0;
    wait_csts(csts_word(1'b1, 1'b0, 2'b10), 10, "abrupt acknowledged late");
    disable_controller("disable");
    wait_csts(csts_word(1'b0, 1'b0, 2'b10), 40, "disable");
    queues_clear();

    // EN cleared during a normal shutdown
    reg_write(A_CC, 32'h0);
    enable_controller(8, 8, 1'b0);
    events.delete();
    set_idle(1'b0);
    reg_write(A_CC, model_cc | 32'h0000_4000);
    wait_csts(csts_word(1'b1, 1'b0, 2'b01), 10, "shutdown before disable");
    disable_controller("disable during shutdown");
    busy_for(20);
    if (!ctrl_stop) fail("no stop after EN cleared during a shutdown");
    set_idle(1'b1);
    wait_csts(csts_word(1'b0, 1'b0, 2'b01), 40, "disable during shutdown");
    expect_events('{EVT_SHN_NORMAL, EVT_DISABLE, EVT_DISABLED}, "disable during shutdown");
    shutdown_ack <= 1'b1;
    @(posedge clk);
    shutdown_ack <= 1'b0;
    wait_csts(csts_word(1'b0, 1'b0, 2'b10), 10, "acknowledge after the disable");
    queues_clear();
  endtask

  // ----------------------------------------------------------------------------
  // Shutdown acknowledge against mailbox entries
  // ----------------------------------------------------------------------------
  task automatic ack_pulse();
    shutdown_ack <= 1'b1;
    @(posedge clk);
    shutdown_ack <= 1'b0;
  endtask

  task automatic mbox_pulse(bit with_ack);
    mbox_taken   <= 1'b1;
    shutdown_ack <= with_ack;
    @(posedge clk);
    mbox_taken   <= 1'b0;
    shutdown_ack <= 1'b0;
  endtask

  // The last entry bound for the mailbox is taken, so the hardware path is
  // idle from the next cycle on
  task automatic last_entry_taken(bit with_ack);
    mbox_pulse(with_ack);
    cmd_hw_idle <= 1'b1;
  endtask

  task automatic hold_csts(bit [31:0] want, int reads, string what);
    for (int n = 0; n < reads; n++) begin
      read_expect(A_CSTS, want, what);
      repeat ($urandom_range(2, 10)) @(posedge clk);
    end
  endtask

  // Firmware holds commands and one entry still waits for the mailbox
  task automatic start_normal_held(string what);
    enable_controller(8, 8, 1'b0);
    events.delete();
    set_idle(1'b1);
    cmd_idle    <= 1'b0;
    cmd_hw_idle <= 1'b0;
    reg_write(A_CC, model_cc | 32'h0000_4000);
    wait_csts(csts_word(1'b1, 1'b0, 2'b01), 10, what);
    expect_events('{EVT_SHN_NORMAL}, what);
  endtask

  task automatic start_abrupt(string what);
    enable_controller(8, 8, 1'b0);
    events.delete();
    set_idle(1'b0);
    reg_write(A_CC, model_cc | 32'h0000_8000);
    wait_csts(csts_word(1'b1, 1'b0, 2'b01), 10, what);
    expect_events('{EVT_SHN_ABRUPT}, what);
  endtask

  task automatic end_round(bit [1:0] shst, string what);
    set_idle(1'b1);
    disable_controller(what);
    wait_csts(csts_word(1'b0, 1'b0, shst), 40, what);
    expect_events('{EVT_DISABLE, EVT_DISABLED}, what);
    queues_clear();
    reg_write(A_CC, 32'h0);
  endtask

  // Drained without a valid acknowledge, then completed by a new one
  task automatic finish_after_drop(string what);
    repeat (20) @(posedge clk);
    hold_csts(csts_word(1'b1, 1'b0, 2'b01), 4, {what, ", drained"});
    ack_pulse();
    wait_csts(csts_word(1'b1, 1'b0, 2'b10), 10, {what, ", second acknowledge"});
    expect_no_events({what, ", second acknowledge"});
    end_round(2'b10, what);
  endtask

  task automatic test_shn_ack_dropped();
    int gaps[4];
    gaps = '{0, 1, 3, $urandom_range(4, 40)};
    foreach (gaps[i]) begin
      string what;
      what = $sformatf("entry %0d cycles after the acknowledge", gaps[i]);
      start_normal_held(what);
      ack_pulse();
      repeat (gaps[i]) @(posedge clk);
      last_entry_taken(1'b0);
      expect_events('{EVT_SHN_NORMAL}, what);
      if (fetch_enable || ctrl_stop) fail({what, ": fetch or stop changed"});
      finish_after_drop(what);
    end

    // Two entries in turn, each after an acknowledge
    start_normal_held("two entries");
    ack_pulse();
    repeat ($urandom_range(1, 8)) @(posedge clk);
    mbox_pulse(1'b0);
    expect_events('{EVT_SHN_NORMAL}, "first entry");
    ack_pulse();
    repeat ($urandom_range(1, 8)) @(posedge clk);
    last_entry_taken(1'b0);
    expect_events('{EVT_SHN_NORMAL}, "second entry");
    finish_after_drop("two entries");
  endtask

  task automatic test_shn_ack_same_cycle();
    for (int earlier = 0; earlier < 2; earlier++) begin
      string what;
      what = (earlier != 0) ? "same cycle, earlier acknowledge" : "same cycle";
      start_normal_held(what);
      if (earlier != 0) begin
        ack_pulse();
        repeat ($urandom_range(1, 10)) @(posedge clk);
      end
      last_entry_taken(1'b1);
      expect_events('{EVT_SHN_NORMAL}, what);
      finish_after_drop(what);
    end
  endtask

  task automatic test_shn_mbox_no_ack();
    // While ready
    enable_controller(8, 8, 1'b0);
    events.delete();
    mbox_pulse(1'b0);
    expect_no_events("entry while ready");
    read_expect(A_CSTS, csts_word(1'b1, 1'b0, 2'b00), "entry while ready");
    if (!fetch_enable || ctrl_stop) fail("entry while ready changed fetch or stop");
    end_round(2'b00, "disable after ready");

    // No acknowledge given before the entry
    start_normal_held("entry without acknowledge");
    last_entry_taken(1'b0);
    expect_no_events("entry without acknowledge");
    repeat (20) @(posedge clk);
    hold_csts(csts_word(1'b1, 1'b0, 2'b01), 4, "drained, no acknowledge");
    ack_pulse();
    wait_csts(csts_word(1'b1, 1'b0, 2'b10), 10, "acknowledge after the drain");
    expect_no_events("acknowledge after the drain");
    end_round(2'b10, "entry without acknowledge");

    // Firmware serves the entry and acknowledges while a transfer is still out
    start_normal_held("acknowledge after the entry");
    dma_idle <= 1'b0;
    last_entry_taken(1'b0);
    repeat ($urandom_range(1, 10)) @(posedge clk);
    ack_pulse();
    repeat (20) @(posedge clk);
    read_expect(A_CSTS, csts_word(1'b1, 1'b0, 2'b01), "transfer still out");
    dma_idle <= 1'b1;
    wait_csts(csts_word(1'b1, 1'b0, 2'b10), 10, "acknowledge after the entry");
    expect_no_events("acknowledge after the entry");
    end_round(2'b10, "acknowledge after the entry");
  endtask

  task automatic test_shn_ack_kept();
    // Acknowledge before the drain
    start_normal_held("acknowledge before the drain");
    ack_pulse();
    repeat (30) @(posedge clk);
    read_expect(A_CSTS, csts_word(1'b1, 1'b0, 2'b01), "acknowledge before the drain");
    cmd_hw_idle <= 1'b1;
    wait_csts(csts_word(1'b1, 1'b0, 2'b10), 10, "drained after the acknowledge");
    expect_no_events("drained after the acknowledge");
    end_round(2'b10, "acknowledge before the drain");

    // Acknowledge after the drain
    start_normal_held("acknowledge after the drain");
    cmd_hw_idle <= 1'b1;
    repeat (20) @(posedge clk);
    hold_csts(csts_word(1'b1, 1'b0, 2'b01), 2, "drained, no acknowledge");
    ack_pulse();
    wait_csts(csts_word(1'b1, 1'b0, 2'b10), 10, "acknowledge after the drain");
    expect_no_events("acknowledge after the drain");
    end_round(2'b10, "acknowledge after the drain");
  endtask

  task automatic test_shn_abrupt_mbox();
    for (int kind = 0; kind < 4; kind++) begin
      string what;
      what = $sformatf("abrupt shutdown, case %0d", kind);
      start_abrupt(what);
      case (kind)
        0: begin
          ack_pulse();
          mbox_pulse(1'b0);
        end
        1: begin
          ack_pulse();
          repeat ($urandom_range(1, 20)) @(posedge clk);
          mbox_pulse(1'b0);
        end
        2: mbox_pulse(1'b1);
        default: mbox_pulse(1'b0);
      endcase
      expect_no_events(what);
      if (!ctrl_stop) fail({what, ": stop dropped"});
      set_idle(1'b1);
      if (kind == 3) begin
        repeat (20) @(posedge clk);
        hold_csts(csts_word(1'b1, 1'b0, 2'b01), 2, {what, ", drained"});
        ack_pulse();
      end
      wait_csts(csts_word(1'b1, 1'b0, 2'b10), 10, {what, ", complete"});
      expect_no_events({what, ", complete"});
      end_round(2'b10, what);
    end
  endtask

  // ----------------------------------------------------------------------------
  // SHN_ACK written around the CC write that starts a shutdown
  // ----------------------------------------------------------------------------
  // The sweep reaches this many cycles past the one in which HWSTAT first shows
  // SHN_NORMAL
  localparam int ACK_PAST_HWSTAT = 4;

  longint      cc_aw_cycle;
  longint      cc_w_cycle;
  longint      ack_cycle;
  bit   [ 1:0] ack_shst;
  longint      hwstat_cycle;
  int unsigned fw_ack_pulses = 0;

  // CSTS.SHST in the write cycle of each acknowledge, as a BAR0 read would
  // return it, and the first cycle of each HWSTAT state after an event
  always @(posedge clk) begin
    if (rst_n) begin
      if (awvalid && awready && (awaddr == A_CC)) cc_aw_cycle = cycle;
      if (wvalid && wready) cc_w_cycle = cycle;
      if (fwb_wr && (fwb_addr == FW_SHN_ACK) && fwb_wdata[0]) begin
        ack_cycle = cycle;
        ack_shst  = u_regs.regs_csts_shst;
      end
      if (evt_valid && (evt_code == EVT_SHN_NORMAL)) hwstat_cycle = cycle + 1;
      if (fw_ack) fw_ack_pulses++;
    end
  end

  task automatic fw_write(bit [11:0] addr, bit [31:0] data);
    fwb_addr  <= addr;
    fwb_wdata <= data;
    fwb_wr    <= 1'b1;
    @(posedge clk);
    fwb_wr    <= 1'b0;
    fwb_addr  <= FW_HWSTAT;
    fwb_wdata <= '0;
  endtask

  task automatic fw_read(bit [11:0] addr, output bit [31:0] data);
    fwb_addr <= addr;
    @(posedge clk);
    data = fwb_rdata;
    fwb_addr <= FW_HWSTAT;
  endtask

  // A CC write with AW and W in one cycle, and an SHN_ACK write whose access
  // cycle comes offset cycles after that handshake. The write is checked
  // against the cycle it was meant for.
  task automatic cc_write_with_ack(bit [31:0] cc, int offset, string what);
    fast_host = 1'b1;
    fork
      reg_write(A_CC, cc);
      begin
        repeat (offset) @(posedge clk);
        fw_write(FW_SHN_ACK, 32'h1);
      end
    join
    fast_host = 1'b0;
    repeat (offset + 2) @(posedge clk);
    if ((cc_aw_cycle != cc_w_cycle) || (ack_cycle - cc_w_cycle != longint'(offset))) begin
      fail($sformatf("%s: CC handshakes in cycles %0d and %0d, acknowledge in cycle %0d", what,
                     cc_aw_cycle, cc_w_cycle, ack_cycle));
    end
  endtask

  // Firmware has served the entry and acknowledges once more
  task automatic second_ack(bit rdy, string what);
    fwb_held <= 1'b0;
    cmd_idle <= 1'b1;
    repeat (2) @(posedge clk);
    fw_write(FW_SHN_ACK, 32'h1);
    wait_csts(csts_word(rdy, 1'b0, 2'b10), 10, {what, ", second acknowledge"});
  endtask

  // Normal shutdown whose hardware path drains at once, while the mailbox
  // holds an entry that firmware has not popped. An acknowledge written while
  // SHST reads 01b must be refused, one written earlier is ignored, and SHST
  // stays 01b until an acknowledge after the entry was served.
  task automatic test_shn_ack_cc_window();
    int last = 0;
    for (int offset = 0; offset <= last || offset < 3; offset++) begin
      string       what;
      int unsigned pulses_before;
      bit   [31:0] word;
      what = $sformatf("normal shutdown, acknowledge %0d cycles after the CC write", offset);
      enable_controller(8, 8, 1'b0);
      events.delete();
      set_idle(1'b1);
      cmd_idle <= 1'b0;
      fwb_held <= 1'b1;
      fw_write(FW_EVT_STATUS, 32'h1 << FW_EV_SHN_NORMAL);
      pulses_before = fw_ack_pulses;
      cc_write_with_ack(model_cc | 32'h0000_4000, offset, what);
      repeat (30) @(posedge clk);
      if (offset == 0) last = int'(hwstat_cycle - cc_w_cycle) + ACK_PAST_HWSTAT;

      if ((ack_shst != 2'b00) && (fw_ack_pulses != pulses_before)) begin
        fail($sformatf("%s: acknowledge passed on, written with SHST %0d", what, ack_shst));
      end
      if ((ack_shst == 2'b00) && (fw_ack_pulses == pulses_before)) begin
        fail({what, ": acknowledge refused before the shutdown started"});
      end
      fw_read(FW_EVT_STATUS, word);
      if (!word[FW_EV_SHN_NORMAL]) fail({what, ": SHN_NORMAL not raised"});
      fw_read(FW_HWSTAT, word);
      if (word[2:0] != 3'd3) fail($sformatf("%s: HWSTAT %0d", what, word[2:0]));

      hold_csts(csts_word(1'b1, 1'b0, 2'b01), 3, {what, ", drained with the entry held"});
      expect_events('{EVT_SHN_NORMAL}, what);
      second_ack(1'b1, what);
      end_round(2'b10, what);
    end
    if (last < 3 + ACK_PAST_HWSTAT) fail($sformatf("sweep ended %0d cycles after the CC write", last));
  endtask

  // Abrupt shutdown, and a disable during a normal shutdown, with an entry
  // held. Both drains wait for every context, so SHST cannot reach 10b before
  // firmware has completed the entry, whatever the acknowledge.
  task automatic test_shn_ack_cc_other();
    for (int offset = 0; offset < 12; offset++) begin
      string       what;
      int unsigned pulses_before;
      bit          counted;
      what = $sformatf("abrupt shutdown, acknowledge %0d cycles after the CC write", offset);
      enable_controller(8, 8, 1'b0);
      events.delete();
      set_idle(1'b1);
      cmd_idle <= 1'b0;
      fwb_held <= 1'b1;
      pulses_before = fw_ack_pulses;
      cc_write_with_ack(model_cc | 32'h0000_8000, offset, what);
      repeat (30) @(posedge clk);
      if (fw_ack_pulses == pulses_before) fail({what, ": acknowledge refused"});
      counted = (ack_shst != 2'b00);
      hold_csts(csts_word(1'b1, 1'b0, 2'b01), 3, {what, ", entry held"});
      expect_events('{EVT_SHN_ABRUPT}, what);
      fwb_held <= 1'b0;
      cmd_idle <= 1'b1;
      if (counted) begin
        wait_csts(csts_word(1'b1, 1'b0, 2'b10), 10, {what, ", drained"});
      end else begin
        repeat (20) @(posedge clk);
        hold_csts(csts_word(1'b1, 1'b0, 2'b01), 2, {what, ", drained, acknowledge ignored"});
        second_ack(1'b1, what);
      end
      end_round(2'b10, what);
    end

    // The disable meets the normal shutdown before and after its drain ended
    for (int drained = 0; drained < 2; drained++) begin
      for (int offset = 0; offset < 12; offset++) begin
        string       what;
        int unsigned pulses_before;
        bit          refused;
        what = $sformatf("disable in a normal shutdown, drained %0d, acknowledge %0d cycles after the CC write",
                         drained, offset);
        start_normal_held(what);
        fwb_held    <= 1'b1;
        cmd_hw_idle <= (drained != 0);
        repeat (10) @(posedge clk);
        pulses_before = fw_ack_pulses;
        cc_write_with_ack(model_cc & ~32'h1, offset, what);
        repeat (30) @(posedge clk);
        refused = (fw_ack_pulses == pulses_before);
        hold_csts(csts_word(1'b1, 1'b0, 2'b01), 3, {what, ", entry held"});
        fwb_held    <= 1'b0;
        cmd_idle    <= 1'b1;
        cmd_hw_idle <= 1'b1;
        if (refused) begin
          wait_csts(csts_word(1'b0, 1'b0, 2'b01), 40, {what, ", disabled"});
          second_ack(1'b0, what);
        end else begin
          wait_csts(csts_word(1'b0, 1'b0, 2'b10), 40, {what, ", disabled"});
        end
        expect_events('{EVT_DISABLE, EVT_DISABLED}, what);
        queues_clear();
        reg_write(A_CC, 32'h0);
      end
    end
  endtask

  task automatic test_msix();
    bit [31:0] got;
    enable_controller(8, 8, 1'b0);
    msix_checking = 1'b1;
    // Writes and reads through to the interrupt unit
    for (int n = 0; n < 60; n++) begin
      bit [13:0] addr;
      bit [31:0] data;
      bit [ 3:0] strb;
      addr              = A_MSIX + 14'($urandom_range(0, 2047) * 4);
      data              = $urandom;
      strb              = ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF;
      msix_expect_write = 1'b1;
      msix_expect_addr  = addr[12:0];
      msix_expect_data  = data;
      msix_expect_strb  = strb;
      msix_forwarded    = 0;
      bar_write(addr, data, strb);
      if (msix_forwarded != 1) fail("MSI-X write not forwarded once");
      msix_expect_write = 1'b0;
      msix_forwarded    = 0;
      bar_read(addr, got);
      if (msix_forwarded != 1) fail("MSI-X read not forwarded once");
      if (got != msix_store[int'(addr[12:2])]) fail($sformatf("MSI-X read %h gave %h", addr, got));
    end
    msix_checking = 1'b0;

    // Reads wait for the messages issued before them
    msix_traffic  = 1'b1;
    msix_lag      = 30;
    for (int n = 0; n < 40; n++) begin
      bit     [7:0] target;
      longint       start;
      repeat ($urandom_range(0, 30)) @(posedge clk);
      if ($urandom_range(0, 1) == 0) bar_read(A_CSTS, got);
      else bar_read(A_MSIX + 14'($urandom_range(0, 32) * 16), got);
    end
    msix_traffic = 1'b0;
    msix_lag     = 0;
    while (msix_done != msix_issued) @(posedge clk);
    if (reads_held < 10) fail($sformatf("only %0d reads met MSI-X writes in flight", reads_held));

    // Without messages in flight a read is not delayed
    begin
      longint start;
      fast_host = 1'b1;
      start     = cycle;
      bar_read(A_VS, got);
      if (cycle - start > 6) fail($sformatf("plain read took %0d cycles", cycle - start));
      fast_host = 1'b0;
    end
  endtask

  task automatic test_fatal();
    enable_controller(8, 8, 1'b0);
    events.delete();
    fetch_fatal <= 1'b1;
    @(posedge clk);
    fetch_fatal <= 1'b0;
    wait_csts(csts_word(1'b1, 1'b1, 2'b00), 10, "fetch fatal");
    expect_events('{EVT_FATAL}, "fetch fatal");
    if (fetch_enable) fail("fetching after a fatal error");
    q_ready_for_sq = 1'b1;
    doorbell(1'b1, 0, 32'd1);
    disable_controller("disable after fatal");
    wait_csts(csts_word(1'b0, 1'b0, 2'b00), 40, "disable after fatal");
    expect_events('{EVT_DISABLE, EVT_DISABLED}, "disable after fatal");
    queues_clear();
    reg_write(A_CC, 32'h0);
    enable_controller(8, 8, 1'b0);
    events.delete();
    dma_fatal <= 1'b1;
    @(posedge clk);
    dma_fatal <= 1'b0;
    dma_fatal <= 1'b1;
    @(posedge clk);
    dma_fatal <= 1'b0;
    wait_csts(csts_word(1'b1, 1'b1, 2'b00), 10, "dma fatal");
    expect_events('{EVT_FATAL}, "dma fatal");
  endtask

  // Reset in the middle of doorbell and MSI-X traffic, then an access in the
  // first cycle after it
  task automatic test_reset();
    bit [31:0] got;
    enable_controller(16, 16, 1'b1);
    create_pair(1, 16, 16);
    msix_traffic = 1'b1;
    msix_lag     = 20;
    fork
      begin
        random_doorbells(1000);
      end
      begin
        for (int n = 0; n < 1000; n++) begin
          bar_read(A_MSIX + 14'($urandom_range(0, 300) * 4), got);
        end
      end
      begin
        repeat (400) @(posedge clk);
      end
    join_any
    disable fork;
    rst_n    <= 1'b0;
    awvalid  <= 1'b0;
    wvalid   <= 1'b0;
    arvalid  <= 1'b0;
    bready   <= 1'b0;
    rready   <= 1'b0;
    fq_valid <= 1'b0;
    msix_traffic = 1'b0;
    repeat (3) @(posedge clk);
    if (awready || wready || arready) fail("BAR0 ready while in reset");
    events.delete();
    db_results.delete();
    qctx_events.delete();
    qctx_event_qids.delete();
    model_reset();
    queues_clear();
    // A read and a write presented in the first cycle after reset are taken
    // in that cycle or the next
    rst_n   <= 1'b1;
    arvalid <= 1'b1;
    araddr  <= A_CAP;
    awvalid <= 1'b1;
    awaddr  <= A_AQA;
    wvalid  <= 1'b1;
    wdata   <= 32'h0011_0022;
    wstrb   <= 4'hF;
    @(posedge clk);
    if (!(arready && awready && wready)) begin
      if (arready || awready || wready) fail("BAR0 channels not ready together after reset");
      @(posedge clk);
      if (!arready || !awready || !wready) fail("BAR0 not ready in the second cycle after reset");
    end
    arvalid <= 1'b0;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    model_write(A_AQA, 32'h0011_0022, 4'hF);
    rready <= 1'b1;
    bready <= 1'b1;
    do @(posedge clk); while (!rvalid);
    if (rdata != CAP_LO_VAL) fail($sformatf("first read after reset gave %h", rdata));
    rready <= 1'b0;
    while (!bvalid) @(posedge clk);
    @(posedge clk);
    bready <= 1'b0;
    read_expect(A_CSTS, 32'h0, "CSTS after reset");
    if (sq_valid != '0 || cq_valid != '0) fail("queues valid after reset");
    if (fetch_enable || ctrl_stop) fail("controller outputs after reset");
    check_registers("after reset");
    enable_controller(16, 16, 1'b0);
    create_pair(1, 16, 16);
    random_doorbells(100);
  endtask

  // Reads on the tail port beside doorbell writes, their events and clears
  task automatic test_tail_port();
    enable_controller(64, 64, 1'b0);
    for (int q = 1; q <= 8; q++) create_pair(q, $urandom_range(2, 256), 16);
    events.delete();
    for (int n = 0; n < 400; n++) begin
      int q;
      q = $urandom_range(0, 8);
      fast_host = 1'($urandom_range(0, 1));
      doorbell(1'b1, q, 32'($urandom_range(0, q_sq_size[q] - 1)));
      if ($urandom_range(0, 40) == 0) begin
        bit [1:0] result;
        int       size;
        size = $urandom_range(2, 256);
        fw_prim(OP_DELETE_SQ, q == 0 ? 1 : q, 0, 0, result);
        fw_prim(OP_CREATE_SQ, q == 0 ? 1 : q, size - 1, q == 0 ? 1 : q, result);
        if (result != 0) fail("CREATE_SQ refused");
        @(posedge clk);
        q_sq_size[q == 0 ? 1 : q] = size;
        q_sq_tail[q == 0 ? 1 : q] = 0;
        check_tail(q == 0 ? 1 : q);
      end
    end
    fast_host = 1'b0;
    check_pointers();
    $display("INFO  %0d tail reads, %0d with the event, %0d beside the write", tail_reads,
             tail_event_reads, tail_write_reads);
    if (tail_event_reads < 300) fail($sformatf("only %0d reads with an event", tail_event_reads));
    if (tail_write_reads < 50) fail($sformatf("only %0d reads beside a write", tail_write_reads));
  endtask

  // A doorbell write and a Create SQ clear of another queue in one cycle
  task automatic test_tail_clear();
    int tries;
    enable_controller(16, 16, 1'b0);
    for (int q = 1; q <= 3; q++) create_pair(q, 64, 64);
    events.delete();
    tries = 60;
    for (int n = 0; n < tries; n++) begin
      int       q;
      int       other;
      bit [31:0] value;
      q     = $urandom_range(1, 3);
      other = ($urandom_range(0, 3) == 0) ? $urandom_range(10, NQ - 1) : 1 + (q % 3);
      if (q_sq_valid[other]) doorbell(1'b1, other, 32'($urandom_range(1, 63)));
      value        = 32'((q_sq_tail[q] + $urandom_range(1, 63)) % 64);
      inject_qid   = 6'(other);
      inject_armed = 1'b1;
      fast_host    = 1'($urandom_range(0, 1));
      doorbell(1'b1, q, value);
      if (inject_armed) fail("no doorbell tail write to place the Create SQ event in");
      inject_armed = 1'b0;
      if (q_sq_valid[other]) begin
        q_sq_tail[other] = 0;
        check_tail(other);
      end
      check_tail(q);
    end
    fast_host = 1'b0;
    $display("INFO  %0d Create SQ events met a doorbell write, %0d stall cycles", inject_count,
             stall_count);
    if (inject_count != tries || stall_count != tries) begin
      fail($sformatf("%0d events and %0d stalls for %0d meetings", inject_count, stall_count, tries));
    end
    random_doorbells(100);
  endtask

  // CQ head doorbells answered by the completion engine model
  task automatic test_cq_verdict();
    longint start;
    enable_controller(8, 8, 1'b0);
    create_pair(1, 8, 8);
    create_pair(2, 16, 16);
    events.delete();

    // Three entries posted on CQ 1
    q_cq_tail[1] = 3;
    doorbell(1'b0, 1, 32'd5);
    doorbell(1'b0, 1, 32'd3);
    doorbell(1'b0, 1, 32'd2);
    doorbell(1'b0, 1, 32'd8);
    doorbell(1'b0, 9, 32'd0);

    // A slow verdict holds the write response
    cpl_delay_min = 30;
    cpl_delay_max = 40;
    start         = cycle;
    doorbell(1'b0, 2, 32'd0);
    if (cycle - start < 32) fail($sformatf("CQ doorbell finished in %0d cycles", cycle - start));

    // A refusal stands even for a value inside the posted entries
    cpl_delay_min  = 0;
    cpl_delay_max  = 3;
    cpl_refuse_all = 1'b1;
    q_cq_tail[2]   = 10;
    doorbell(1'b0, 2, 32'd4);
    cpl_refuse_all = 1'b0;
    doorbell(1'b0, 2, 32'd4);

    cpl_delay_max = 8;
    random_doorbells(400);
    $display("INFO  %0d CQ doorbells reached the completion engine, %0d answered in the transfer cycle",
             cpl_received, cpl_same_cycle);
    if (cpl_same_cycle == 0) fail("no verdict came in the transfer cycle");
    if (events.size() != 0) fail("controller event during doorbell traffic");
  endtask

  // ----------------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regs_enable";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    awvalid        = 1'b0;
    wvalid         = 1'b0;
    bready         = 1'b0;
    arvalid        = 1'b0;
    rready         = 1'b0;
    awaddr         = '0;
    araddr         = '0;
    wdata          = '0;
    wstrb          = '0;
    fq_valid       = 1'b0;
    fq_op          = '0;
    fq_qid         = '0;
    fq_base        = '0;
    fq_qsize       = '0;
    fq_cqid        = '0;
    shutdown_ack   = 1'b0;
    fwb_wr         = 1'b0;
    fwb_addr       = FW_HWSTAT;
    fwb_wdata      = '0;
    fwb_held       = 1'b0;
    fetch_idle     = 1'b1;
    cmd_idle       = 1'b1;
    cmd_hw_idle    = 1'b1;
    mbox_taken     = 1'b0;
    dma_idle       = 1'b1;
    cpl_idle       = 1'b1;
    init_done      = 1'b1;
    fetch_fatal    = 1'b0;
    dma_fatal      = 1'b0;
    fetch_sq_idle  = '1;
    q_ready_for_sq = 1'b0;
    model_reset();
    queues_clear();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    case (test_name)
      "regs_enable":     test_enable();
      "regs_doorbell":   test_doorbell();
      "regs_throughput": test_throughput();
      "regs_disable":    test_disable();
      "regs_shutdown":   test_shutdown();
      "regs_msix":       test_msix();
      "regs_fatal":      test_fatal();
      "regs_reset":      test_reset();
      "regs_tail_port":  test_tail_port();
      "regs_tail_clear": test_tail_clear();
      "regs_cq_verdict": test_cq_verdict();
      "regs_shn_ack_dropped":    test_shn_ack_dropped();
      "regs_shn_ack_same_cycle": test_shn_ack_same_cycle();
      "regs_shn_mbox_no_ack":    test_shn_mbox_no_ack();
      "regs_shn_ack_kept":       test_shn_ack_kept();
      "regs_shn_abrupt_mbox":    test_shn_abrupt_mbox();
      "regs_shn_ack_cc_window":  test_shn_ack_cc_window();
      "regs_shn_ack_cc_other":   test_shn_ack_cc_other();
      default:           fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (20) @(posedge clk);
    $display("INFO  %0d cycles", cycle);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #50000000;
    $display("FAIL %s: timeout", test_name);
    $finish;
  end

endmodule
