// ============================================================================
// csh_fw_tb.sv
// Unit testbench for the firmware unit
// ============================================================================

module csh_fw_tb;

  // ----------------------------------------------------------------------------
  // Register offsets and codes, as the specification gives them
  // ----------------------------------------------------------------------------
  localparam bit [11:0] R_ID          = 12'h000;
  localparam bit [11:0] R_HWSTAT      = 12'h004;
  localparam bit [11:0] R_CC          = 12'h008;
  localparam bit [11:0] R_EVT_STATUS  = 12'h010;
  localparam bit [11:0] R_EVT_ENABLE  = 12'h014;
  localparam bit [11:0] R_SHN_ACK     = 12'h018;
  localparam bit [11:0] R_ARB         = 12'h020;
  localparam bit [11:0] R_AGG_TICK    = 12'h024;
  localparam bit [11:0] R_DBERR_INFO  = 12'h030;
  localparam bit [11:0] R_DBERR_VALUE = 12'h034;
  localparam bit [11:0] R_ERR_INFO    = 12'h040;
  localparam bit [11:0] R_ERR_ADDR_LO = 12'h044;
  localparam bit [11:0] R_ERR_ADDR_HI = 12'h048;
  localparam bit [11:0] R_QOP_BASE_LO = 12'h060;
  localparam bit [11:0] R_QOP_BASE_HI = 12'h064;
  localparam bit [11:0] R_QOP_SIZE    = 12'h068;
  localparam bit [11:0] R_QOP_ATTR    = 12'h06C;
  localparam bit [11:0] R_QOP_AGG     = 12'h070;
  localparam bit [11:0] R_QOP_CTRL    = 12'h074;
  localparam bit [11:0] R_QOP_STATUS  = 12'h078;
  localparam bit [11:0] R_NS_BASE     = 12'h080;
  localparam bit [11:0] R_MBOX_COUNT  = 12'h200;
  localparam bit [11:0] R_MBOX_INFO   = 12'h204;
  localparam bit [11:0] R_MBOX_POP    = 12'h208;
  localparam bit [11:0] R_MBOX_SQE    = 12'h240;
  localparam bit [11:0] R_CPL_CTX     = 12'h300;
  localparam bit [11:0] R_CPL_STATUS  = 12'h304;
  localparam bit [11:0] R_CPL_DW0     = 12'h308;
  localparam bit [11:0] R_CPL_DW1     = 12'h30C;
  localparam bit [11:0] R_CPL_NDMA    = 12'h310;
  localparam bit [11:0] R_CPL_CTRL    = 12'h314;
  localparam bit [11:0] R_DMA_CTX     = 12'h340;
  localparam bit [11:0] R_DMA_TOTAL   = 12'h344;
  localparam bit [11:0] R_DMA_CHUNK   = 12'h348;
  localparam bit [11:0] R_DMA_BYTES   = 12'h34C;
  localparam bit [11:0] R_DMA_BUF     = 12'h350;
  localparam bit [11:0] R_DMA_DIR     = 12'h354;
  localparam bit [11:0] R_DMA_CTRL    = 12'h358;
  localparam bit [11:0] R_RET_COUNT   = 12'h360;
  localparam bit [11:0] R_RET         = 12'h364;
  localparam bit [11:0] R_RET_POP     = 12'h368;
  localparam bit [11:0] R_ABT_BASE    = 12'h400;

  localparam int EV_MBOX       = 0;
  localparam int EV_DMA_RET    = 1;
  localparam int EV_QOP_DONE   = 2;
  localparam int EV_DB_ERR     = 3;
  localparam int EV_XFER_ERR   = 4;
  localparam int EV_FWCPL_DROP = 5;
  localparam int EV_SHN_NORMAL = 8;
  localparam int EV_ABORT      = 13;

  localparam bit [2:0] OP_CREATE_SQ  = 3'd0;
  localparam bit [2:0] OP_CREATE_CQ  = 3'd1;
  localparam bit [2:0] OP_DELETE_SQ  = 3'd2;
  localparam bit [2:0] OP_DELETE_CQ  = 3'd3;
  localparam bit [2:0] OP_SET_AGG    = 3'd4;
  localparam bit [2:0] OP_DEL_START  = 3'd6;

  localparam bit [1:0] RES_OK      = 2'd0;
  localparam bit [1:0] RES_REFUSED = 2'd1;
  localparam bit [1:0] RES_BAD_QID = 2'd2;

  localparam bit [2:0] CEV_ENABLE     = 3'd0;
  localparam bit [2:0] CEV_DISABLE    = 3'd1;
  localparam bit [2:0] CEV_SHN_NORMAL = 3'd2;
  localparam bit [2:0] CEV_SHN_ABRUPT = 3'd3;
  localparam bit [2:0] CEV_BAD_CONFIG = 3'd4;
  localparam bit [2:0] CEV_FATAL      = 3'd5;
  localparam bit [2:0] CEV_DISABLED   = 3'd6;

  localparam bit [2:0] ABT_IDLE      = 3'd0;
  localparam bit [2:0] ABT_ARMED     = 3'd1;
  localparam bit [2:0] ABT_ABORTED   = 3'd2;
  localparam bit [2:0] ABT_COMPLETED = 3'd3;
  localparam bit [2:0] ABT_EXPIRED   = 3'd4;

  localparam bit [1:0] ABK_CID = 2'd0;
  localparam bit [1:0] ABK_SQ  = 2'd1;
  localparam bit [1:0] ABK_ALL = 2'd2;
  localparam bit [1:0] ABK_FENCE = 2'd3;

  // ----------------------------------------------------------------------------
  // Clock, reset and test control
  // ----------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  localparam int CLK_PERIOD = 10;

  always #(CLK_PERIOD / 2) clk = ~clk;

  string       test_name;
  int unsigned seed;
  int unsigned errors = 0;
  longint      cycle = 0;
  int unsigned apb_gap_pct = 30;
  int unsigned ready_pct = 60;

  always @(posedge clk) cycle <= cycle + 1;

  bit debug_on;
  initial debug_on = $test$plusargs("DEBUG");
  always @(posedge clk) begin
    if (debug_on) begin
      $display("[%0t] psel %b en %b wr %b addr %h rdy %b rdata %h", $time, apb_psel, apb_penable,
               apb_pwrite, apb_paddr, apb_pready, apb_prdata);
    end
  end

  function automatic void fail(string text);
    errors++;
    $display("ERROR [%0d] %s", cycle, text);
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  // ----------------------------------------------------------------------------
  // DUT signals
  // ----------------------------------------------------------------------------
  logic         apb_psel = 1'b0;
  logic         apb_penable = 1'b0;
  logic         apb_pwrite = 1'b0;
  logic [11:0]  apb_paddr = '0;
  logic [31:0]  apb_pwdata = '0;
  logic         apb_pready;
  logic [31:0]  apb_prdata;
  logic         apb_pslverr;
  logic         fw_irq;
  logic         fw_msixrd_valid;
  logic [12:0]  fw_msixrd_addr;

  logic         fw_qctx_valid;
  logic [2:0]   fw_qctx_op;
  logic [5:0]   fw_qctx_qid;
  logic [63:0]  fw_qctx_base;
  logic [11:0]  fw_qctx_qsize;
  logic [5:0]   fw_qctx_cqid;
  logic [1:0]   fw_qctx_prio;
  logic [5:0]   fw_qctx_iv;
  logic         fw_qctx_ien;
  logic [7:0]   fw_qctx_thr;
  logic [7:0]   fw_qctx_time;
  logic         fw_qctx_cd;
  logic         fw_qctx_ready = 1'b0;
  logic         qctx_fw_done_valid = 1'b0;
  logic [1:0]   qctx_fw_done_result = '0;
  logic         qctx_evt_valid = 1'b0;
  logic [2:0]   qctx_evt_op = '0;
  logic [5:0]   qctx_evt_qid = '0;

  logic         fw_shutdown_ack;
  logic [2:0]   fw_arb_burst;
  logic [7:0]   fw_arb_lpw;
  logic [7:0]   fw_arb_mpw;
  logic [7:0]   fw_arb_hpw;
  logic [3:0]   fw_ns_active;
  logic [3:0]   fw_ns_lba4k;
  logic [255:0] fw_ns_size_flat;
  logic [15:0]  fw_agg_tick;

  logic [3:0]   fw_abort_armed;
  logic [23:0]  fw_abort_sqid_flat;
  logic [63:0]  fw_abort_cid_flat;
  logic [63:0]  fw_abort_seq_flat;

  logic         prp_mbox_valid = 1'b0;
  logic         prp_mbox_ready;
  logic [7:0]   prp_mbox_ctx = '0;
  logic [5:0]   prp_mbox_sqid = '0;
  logic [15:0]  prp_mbox_seq = '0;
  logic [511:0] prp_mbox_sqe = '0;

  logic         fw_dma_valid;
  logic [7:0]   fw_dma_ctx;
  logic [5:0]   fw_dma_chunk;
  logic [18:0]  fw_dma_total_len;
  logic [12:0]  fw_dma_nbytes;
  logic [31:0]  fw_dma_buf_addr;
  logic         fw_dma_dir;
  logic         fw_dma_ready = 1'b0;

  logic         fw_cpl_valid;
  logic [7:0]   fw_cpl_ctx;
  logic [14:0]  fw_cpl_status;
  logic [31:0]  fw_cpl_dw0;
  logic [31:0]  fw_cpl_dw1;
  logic [6:0]   fw_cpl_nreq;
  logic         fw_cpl_ready = 1'b0;

  logic         cmd_dmaret_valid = 1'b0;
  logic         cmd_dmaret_ready;
  logic [7:0]   cmd_dmaret_ctx = '0;
  logic [5:0]   cmd_dmaret_chunk = '0;
  logic [14:0]  cmd_dmaret_status = '0;

  logic         fw_beabort_valid;
  logic [1:0]   fw_beabort_kind;
  logic [5:0]   fw_beabort_sqid;
  logic [15:0]  fw_beabort_cid;
  logic [15:0]  fw_beabort_seq;
  logic         fw_befence_pend;
  logic         fw_beabort_ready = 1'b0;

  logic         regs_fw_evt_valid = 1'b0;
  logic [2:0]   regs_fw_evt_code = '0;
  logic         regs_fw_shn_normal = 1'b0;
  logic         regs_fw_dberr_valid = 1'b0;
  logic         regs_fw_dberr_sq = 1'b0;
  logic [5:0]   regs_fw_dberr_qid = '0;
  logic [31:0]  regs_fw_dberr_value = '0;
  logic [1:0]   regs_fw_dberr_reason = '0;
  logic [31:0]  regs_cc = '0;
  logic [15:0]  fetch_seq_next = '0;
  logic         cmd_fw_stray_valid = 1'b0;
  logic [7:0]   cmd_fw_stray_ctx = '0;
  logic         cmd_fw_abort_valid = 1'b0;
  logic [3:0]   cmd_fw_abort_mask = '0;
  logic         cmd_fw_abort_result = 1'b0;
  logic         dma_err_valid = 1'b0;
  logic [2:0]   dma_err_kind = '0;
  logic [63:0]  dma_err_addr = '0;
  logic [7:0]   dma_err_ctx = '0;
  logic [1:0]   dma_err_resp = '0;

  csh_fw #(
    .NUM_QUEUES (33),
    .NUM_CTX    (256)
  ) u_dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .apb_psel             (apb_psel),
    .apb_penable          (apb_penable),
    .apb_pwrite           (apb_pwrite),
    .apb_paddr            (apb_paddr),
    .apb_pwdata           (apb_pwdata),
    .apb_pready           (apb_pready),
    .apb_prdata           (apb_prdata),
    .apb_pslverr          (apb_pslverr),
    .fw_irq               (fw_irq),
    .fw_msixrd_valid      (fw_msixrd_valid),
    .fw_msixrd_addr       (fw_msixrd_addr),
    .fw_qctx_valid        (fw_qctx_valid),
    .fw_qctx_op           (fw_qctx_op),
    .fw_qctx_qid          (fw_qctx_qid),
    .fw_qctx_base         (fw_qctx_base),
    .fw_qctx_qsize        (fw_qctx_qsize),
    .fw_qctx_cqid         (fw_qctx_cqid),
    .fw_qctx_prio         (fw_qctx_prio),
    .fw_qctx_iv           (fw_qctx_iv),
    .fw_qctx_ien          (fw_qctx_ien),
    .fw_qctx_thr          (fw_qctx_thr),
    .fw_qctx_time         (fw_qctx_time),
    .fw_qctx_cd           (fw_qctx_cd),
    .fw_shutdown_ack      (fw_shutdown_ack),
    .fw_arb_burst         (fw_arb_burst),
    .fw_arb_lpw           (fw_arb_lpw),
    .fw_arb_mpw           (fw_arb_mpw),
    .fw_arb_hpw           (fw_arb_hpw),
    .fw_ns_active         (fw_ns_active),
    .fw_ns_lba4k          (fw_ns_lba4k),
    .fw_ns_size_flat      (fw_ns_size_flat),
    .fw_abort_armed       (fw_abort_armed),
    .fw_abort_sqid_flat   (fw_abort_sqid_flat),
    .fw_abort_cid_flat    (fw_abort_cid_flat),
    .fw_abort_seq_flat    (fw_abort_seq_flat),
    .prp_mbox_ready       (prp_mbox_ready),
    .fw_dma_valid         (fw_dma_valid),
    .fw_dma_ctx           (fw_dma_ctx),
    .fw_dma_chunk         (fw_dma_chunk),
    .fw_dma_total_len     (fw_dma_total_len),
    .fw_dma_nbytes        (fw_dma_nbytes),
    .fw_dma_buf_addr      (fw_dma_buf_addr),
    .fw_dma_dir           (fw_dma_dir),
    .fw_cpl_valid         (fw_cpl_valid),
    .fw_cpl_ctx           (fw_cpl_ctx),
    .fw_cpl_status        (fw_cpl_status),
    .fw_cpl_dw0           (fw_cpl_dw0),
    .fw_cpl_dw1           (fw_cpl_dw1),
    .fw_cpl_nreq          (fw_cpl_nreq),
    .cmd_dmaret_ready     (cmd_dmaret_ready),
    .fw_beabort_valid     (fw_beabort_valid),
    .fw_beabort_kind      (fw_beabort_kind),
    .fw_beabort_sqid      (fw_beabort_sqid),
    .fw_beabort_cid       (fw_beabort_cid),
    .fw_beabort_seq       (fw_beabort_seq),
    .fw_befence_pend      (fw_befence_pend),
    .fw_agg_tick          (fw_agg_tick),
    .fw_msixrd_ready      (1'b0),
    .irq_msixrd_valid     (1'b0),
    .irq_msixrd_rdata     (32'h0),
    .fw_qctx_ready        (fw_qctx_ready),
    .qctx_fw_done_valid   (qctx_fw_done_valid),
    .qctx_fw_done_result  (qctx_fw_done_result),
    .qctx_sq_valid        ({33{1'b0}}),
    .qctx_cq_valid        ({33{1'b0}}),
    .qctx_evt_valid       (qctx_evt_valid),
    .qctx_evt_op          (qctx_evt_op),
    .qctx_evt_qid         (qctx_evt_qid),
    .regs_ctrl_stop       (1'b0),
    .regs_cc              (regs_cc),
    .regs_fw_evt_valid    (regs_fw_evt_valid),
    .regs_fw_evt_code     (regs_fw_evt_code),
    .regs_fw_shn_normal   (regs_fw_shn_normal),
    .regs_fw_dberr_valid  (regs_fw_dberr_valid),
    .regs_fw_dberr_sq     (regs_fw_dberr_sq),
    .regs_fw_dberr_qid    (regs_fw_dberr_qid),
    .regs_fw_dberr_value  (regs_fw_dberr_value),
    .regs_fw_dberr_reason (regs_fw_dberr_reason),
    .fetch_seq_next       (fetch_seq_next),
    .prp_mbox_valid       (prp_mbox_valid),
    .prp_mbox_ctx         (prp_mbox_ctx),
    .prp_mbox_sqid        (prp_mbox_sqid),
    .prp_mbox_seq         (prp_mbox_seq),
    .prp_mbox_sqe         (prp_mbox_sqe),
    .fw_dma_ready         (fw_dma_ready),
    .fw_cpl_ready         (fw_cpl_ready),
    .cmd_fw_stray_valid   (cmd_fw_stray_valid),
    .cmd_fw_stray_ctx     (cmd_fw_stray_ctx),
    .cmd_fw_abort_valid   (cmd_fw_abort_valid),
    .cmd_fw_abort_mask    (cmd_fw_abort_mask),
    .cmd_fw_abort_result  (cmd_fw_abort_result),
    .cmd_dmaret_valid     (cmd_dmaret_valid),
    .cmd_dmaret_ctx       (cmd_dmaret_ctx),
    .cmd_dmaret_chunk     (cmd_dmaret_chunk),
    .cmd_dmaret_status    (cmd_dmaret_status),
    .fw_beabort_ready     (fw_beabort_ready),
    .dma_err_valid        (dma_err_valid),
    .dma_err_kind         (dma_err_kind),
    .dma_err_addr         (dma_err_addr),
    .dma_err_ctx          (dma_err_ctx),
    .dma_err_resp         (dma_err_resp)
  );

  // ----------------------------------------------------------------------------
  // APB driver
  // ----------------------------------------------------------------------------
  task automatic apb_access(input bit write, input bit [11:0] addr, input bit [31:0] data,
                            output bit [31:0] rdata);
    int unsigned waits;
    @(posedge clk);
    while (chance(apb_gap_pct)) @(posedge clk);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= write;
    apb_paddr   <= addr;
    apb_pwdata  <= write ? data : 32'h0;
    @(posedge clk);
    apb_penable <= 1'b1;
    waits = 0;
    do begin
      @(posedge clk);
      waits++;
      if (waits > 200) begin
        fail($sformatf("APB %s at %h has no PREADY", write ? "write" : "read", addr));
        break;
      end
    end while (!apb_pready);
    rdata = apb_prdata;
    if (apb_pslverr) fail($sformatf("PSLVERR at %h", addr));
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic wr(input bit [11:0] addr, input bit [31:0] data);
    bit [31:0] unused;
    apb_access(1'b1, addr, data, unused);
  endtask

  task automatic rd(input bit [11:0] addr, output bit [31:0] data);
    apb_access(1'b0, addr, 32'h0, data);
  endtask

  task automatic expect_rd(input bit [11:0] addr, input bit [31:0] expected, input string what);
    bit [31:0] got;
    rd(addr, got);
    if (got !== expected) fail($sformatf("%s: read %h at %h, expected %h", what, got, addr, expected));
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // ----------------------------------------------------------------------------
  // Pulse helpers for event inputs
  // ----------------------------------------------------------------------------
  // csh_regs sets its normal shutdown view before the event reaches HWSTAT
  // and clears it when the shutdown ends. Here it follows the event.
  task automatic ctrl_event(input bit [2:0] code);
    regs_fw_evt_valid <= 1'b1;
    regs_fw_evt_code  <= code;
    if (code == CEV_SHN_NORMAL) regs_fw_shn_normal <= 1'b1;
    else if (code != CEV_FATAL) regs_fw_shn_normal <= 1'b0;
    @(posedge clk);
    regs_fw_evt_valid <= 1'b0;
  endtask

  task automatic doorbell_error(input bit sq, input bit [5:0] qid, input bit [31:0] value,
                                input bit [1:0] reason);
    regs_fw_dberr_valid  <= 1'b1;
    regs_fw_dberr_sq     <= sq;
    regs_fw_dberr_qid    <= qid;
    regs_fw_dberr_value  <= value;
    regs_fw_dberr_reason <= reason;
    @(posedge clk);
    regs_fw_dberr_valid <= 1'b0;
  endtask

  task automatic transfer_error(input bit [2:0] kind, input bit [63:0] addr, input bit [7:0] ctx,
                                input bit [1:0] resp);
    dma_err_valid <= 1'b1;
    dma_err_kind  <= kind;
    dma_err_addr  <= addr;
    dma_err_ctx   <= ctx;
    dma_err_resp  <= resp;
    @(posedge clk);
    dma_err_valid <= 1'b0;
  endtask

  task automatic abort_report(input bit [3:0] mask, input bit aborted);
    cmd_fw_abort_valid  <= 1'b1;
    cmd_fw_abort_mask   <= mask;
    cmd_fw_abort_result <= aborted;
    @(posedge clk);
    cmd_fw_abort_valid <= 1'b0;
  endtask

  // ----------------------------------------------------------------------------
  // Queue context responder
  // ----------------------------------------------------------------------------
  // A small model of the queue context rules, so the unit sees realistic
  // results and the DELETE_START event of a deletion.
  typedef struct packed {
    bit [2:0]  op;
    bit [5:0]  qid;
    bit [63:0] base;
    bit [11:0] qsize;
    bit [5:0]  cqid;
    bit [1:0]  prio;
    bit [5:0]  iv;
    bit        ien;
    bit [7:0]  thr;
    bit [7:0]  time_;
    bit        cd;
  } prim_t;

  bit    model_sq_valid[33];
  bit    model_cq_valid[33];
  bit [5:0] model_sq_cq[33];
  prim_t prims_seen[$];
  bit [15:0] delete_seq_seen[$];
  int unsigned delete_drain_cycles = 20;

  function automatic bit [1:0] model_result(prim_t p);
    if (p.qid == 0 || p.qid > 32) return RES_BAD_QID;
    case (p.op)
      OP_CREATE_SQ: if (model_sq_valid[p.qid] || p.cqid > 32 || !model_cq_valid[p.cqid]) return RES_REFUSED;
      OP_CREATE_CQ: if (model_cq_valid[p.qid]) return RES_REFUSED;
      OP_DELETE_SQ: if (!model_sq_valid[p.qid]) return RES_REFUSED;
      OP_DELETE_CQ: begin
        if (!model_cq_valid[p.qid]) return RES_REFUSED;
        for (int q = 0; q < 33; q++) if (model_sq_valid[q] && model_sq_cq[q] == p.qid) return RES_REFUSED;
      end
      OP_SET_AGG:   if (!model_cq_valid[p.qid]) return RES_REFUSED;
      default:      return RES_REFUSED;
    endcase
    return RES_OK;
  endfunction

  initial begin
    prim_t p;
    bit [1:0] result;
    forever begin
      @(posedge clk);
      fw_qctx_ready <= rst_n && chance(ready_pct);
      if (rst_n && fw_qctx_valid && fw_qctx_ready) begin
        fw_qctx_ready <= 1'b0;
        p.op = fw_qctx_op;
        p.qid = fw_qctx_qid;
        p.base = fw_qctx_base;
        p.qsize = fw_qctx_qsize;
        p.cqid = fw_qctx_cqid;
        p.prio = fw_qctx_prio;
        p.iv = fw_qctx_iv;
        p.ien = fw_qctx_ien;
        p.thr = fw_qctx_thr;
        p.time_ = fw_qctx_time;
        p.cd = fw_qctx_cd;
        prims_seen.push_back(p);
        result = model_result(p);
        repeat (1 + $urandom % 4) @(posedge clk);
        if (result == RES_OK && p.op == OP_DELETE_SQ) begin
          qctx_evt_valid <= 1'b1;
          qctx_evt_op    <= OP_DEL_START;
          qctx_evt_qid   <= p.qid;
          @(posedge clk);
          qctx_evt_valid <= 1'b0;
          delete_seq_seen.push_back(fetch_seq_next);
          repeat (delete_drain_cycles) @(posedge clk);
        end
        if (result == RES_OK) begin
          case (p.op)
            OP_CREATE_SQ: begin
              model_sq_valid[p.qid] = 1'b1;
              model_sq_cq[p.qid] = p.cqid;
            end
            OP_CREATE_CQ: model_cq_valid[p.qid] = 1'b1;
            OP_DELETE_SQ: model_sq_valid[p.qid] = 1'b0;
            OP_DELETE_CQ: model_cq_valid[p.qid] = 1'b0;
            default: ;
          endcase
        end
        qctx_fw_done_valid  <= 1'b1;
        qctx_fw_done_result <= result;
        @(posedge clk);
        qctx_fw_done_valid <= 1'b0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Completion, DMA and abort sinks
  // ----------------------------------------------------------------------------
  typedef struct packed {
    bit [7:0]  ctx;
    bit [14:0] status;
    bit [31:0] dw0;
    bit [31:0] dw1;
    bit [6:0]  nreq;
  } cpl_t;

  typedef struct packed {
    bit [7:0]  ctx;
    bit [5:0]  chunk;
    bit [18:0] total;
    bit [12:0] nbytes;
    bit [31:0] buf_addr;
    bit        dir;
  } dma_t;

  typedef struct packed {
    bit [7:0]  ctx;
    bit [5:0]  chunk;
    bit [14:0] status;
  } ret_t;

  typedef struct packed {
    bit [1:0]  kind;
    bit [5:0]  sqid;
    bit [15:0] cid;
    bit [15:0] seq;
  } abort_t;

  cpl_t   cpls_seen[$];
  dma_t   dmas_seen[$];
  ret_t   rets_pending[$];
  ret_t   rets_sent[$];
  abort_t aborts_seen[$];
  abort_t fences_seen[$];
  bit [1:0] kinds_seen[$];

  always @(posedge clk) begin
    fw_cpl_ready     <= rst_n && chance(ready_pct);
    fw_dma_ready     <= rst_n && chance(ready_pct);
    fw_beabort_ready <= rst_n && chance(ready_pct);
    if (rst_n && fw_cpl_valid && fw_cpl_ready) begin
      cpls_seen.push_back('{fw_cpl_ctx, fw_cpl_status, fw_cpl_dw0, fw_cpl_dw1, fw_cpl_nreq});
    end
    if (rst_n && fw_dma_valid && fw_dma_ready) begin
      dmas_seen.push_back('{fw_dma_ctx, fw_dma_chunk, fw_dma_total_len, fw_dma_nbytes,
                            fw_dma_buf_addr, fw_dma_dir});
      rets_pending.push_back('{fw_dma_ctx, fw_dma_chunk, ($urandom % 3 == 0) ? 15'h0004 : 15'h0000});
    end
    if (rst_n && fw_beabort_valid && fw_beabort_ready) begin
      if (fw_beabort_kind == ABK_FENCE) begin
        fences_seen.push_back('{fw_beabort_kind, fw_beabort_sqid, fw_beabort_cid, fw_beabort_seq});
      end else begin
        aborts_seen.push_back('{fw_beabort_kind, fw_beabort_sqid, fw_beabort_cid, fw_beabort_seq});
      end
      kinds_seen.push_back(fw_beabort_kind);
    end
  end

  // Returns come back in a shuffled order a few cycles later
  bit returns_on = 1'b1;

  initial begin
    ret_t r;
    int unsigned pick;
    forever begin
      @(posedge clk);
      if (rst_n && returns_on && rets_pending.size() != 0 && chance(30)) begin
        pick = $urandom % rets_pending.size();
        r = rets_pending[pick];
        rets_pending.delete(pick);
        cmd_dmaret_valid  <= 1'b1;
        cmd_dmaret_ctx    <= r.ctx;
        cmd_dmaret_chunk  <= r.chunk;
        cmd_dmaret_status <= r.status;
        do @(posedge clk); while (rst_n && !cmd_dmaret_ready);
        if (rst_n) rets_sent.push_back(r);
        cmd_dmaret_valid <= 1'b0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Mailbox source
  // ----------------------------------------------------------------------------
  typedef struct packed {
    bit [7:0]   ctx;
    bit [5:0]   sqid;
    bit [15:0]  seq;
    bit [511:0] sqe;
  } mbox_t;

  mbox_t mbox_to_send[$];
  mbox_t mbox_sent[$];

  initial begin
    mbox_t m;
    forever begin
      @(posedge clk);
      if (rst_n && mbox_to_send.size() != 0 && chance(50)) begin
        m = mbox_to_send.pop_front();
        prp_mbox_valid <= 1'b1;
        prp_mbox_ctx   <= m.ctx;
        prp_mbox_sqid  <= m.sqid;
        prp_mbox_seq   <= m.seq;
        prp_mbox_sqe   <= m.sqe;
        do @(posedge clk); while (rst_n && !prp_mbox_ready);
        if (rst_n) mbox_sent.push_back(m);
        prp_mbox_valid <= 1'b0;
      end
    end
  end

  function automatic mbox_t random_entry();
    mbox_t m;
    m.ctx  = 8'($urandom);
    m.sqid = 6'($urandom % 33);
    m.seq  = 16'($urandom);
    for (int i = 0; i < 16; i++) m.sqe[i*32+:32] = $urandom;
    return m;
  endfunction

  // ----------------------------------------------------------------------------
  // Test: identification, settings and namespace table
  // ----------------------------------------------------------------------------
  task automatic test_regs();
    bit [31:0] arb;
    bit [63:0] size;
    bit [31:0] cfg;

    expect_rd(R_ID, 32'h4353_0100, "ID");
    expect_rd(R_AGG_TICK, 32'd32000, "AGG_TICK reset");
    expect_rd(R_ARB, 32'h0, "ARB reset");
    expect_rd(R_HWSTAT, 32'h0, "HWSTAT reset");
    expect_rd(12'h00C, 32'h0, "unmapped");
    expect_rd(12'hFFC, 32'h0, "unmapped top");
    wr(12'h00C, 32'hFFFF_FFFF);
    expect_rd(12'h00C, 32'h0, "unmapped after write");

    regs_cc <= 32'h0046_4001;
    idle(1);
    expect_rd(R_CC, 32'h0046_4001, "CC copy");
    wr(R_CC, 32'h0);
    expect_rd(R_CC, 32'h0046_4001, "CC ignores writes");

    for (int k = 0; k < 4; k++) begin
      arb = $urandom;
      wr(R_ARB, arb);
      expect_rd(R_ARB, arb & 32'hFFFF_FF07, "ARB");
      if (fw_arb_burst !== arb[2:0] || fw_arb_lpw !== arb[15:8] || fw_arb_mpw !== arb[23:16] ||
          fw_arb_hpw !== arb[31:24])
        fail("ARB fields at the ports");
    end

    wr(R_AGG_TICK, 32'hABCD_1234);
    expect_rd(R_AGG_TICK, 32'h0000_1234, "AGG_TICK");
    if (fw_agg_tick !== 16'h1234) fail("fw_agg_tick");

    for (int n = 0; n < 4; n++) begin
      size = {$urandom, $urandom};
      cfg  = $urandom;
      wr(R_NS_BASE + 12'(16 * n) + 12'h4, size[31:0]);
      wr(R_NS_BASE + 12'(16 * n) + 12'h8, size[63:32]);
      wr(R_NS_BASE + 12'(16 * n), cfg);
      expect_rd(R_NS_BASE + 12'(16 * n), cfg & 32'h11, "NS_CFG");
      expect_rd(R_NS_BASE + 12'(16 * n) + 12'h4, size[31:0], "NSZE low");
      expect_rd(R_NS_BASE + 12'(16 * n) + 12'h8, size[63:32], "NSZE high");
      expect_rd(R_NS_BASE + 12'(16 * n) + 12'hC, 32'h0, "NS gap");
      if (fw_ns_active[n] !== cfg[0] || fw_ns_lba4k[n] !== cfg[4] ||
          fw_ns_size_flat[n*64+:64] !== size)
        fail($sformatf("namespace %0d at the ports", n + 1));
    end
  endtask

  // ----------------------------------------------------------------------------
  // Test: mailbox
  // ----------------------------------------------------------------------------
  task automatic check_head(input mbox_t m);
    bit [31:0] word;
    expect_rd(R_MBOX_INFO, {m.seq, 2'b00, m.sqid, m.ctx}, "MBOX_INFO");
    for (int i = 0; i < 16; i++) begin
      rd(R_MBOX_SQE + 12'(4 * i), word);
      if (word !== m.sqe[i*32+:32])
        fail($sformatf("MBOX_SQE dword %0d read %h, expected %h", i, word, m.sqe[i*32+:32]));
    end
  endtask

  task automatic test_mbox();
    bit [31:0] count;
    bit [31:0] status;
    mbox_t     m;
    int        popped = 0;
    int        total = 40;

    expect_rd(R_MBOX_COUNT, 0, "empty count");
    expect_rd(R_MBOX_INFO, 0, "empty INFO");
    expect_rd(R_MBOX_SQE + 12'h8, 0, "empty SQE");
    wr(R_MBOX_POP, 1);
    expect_rd(R_MBOX_COUNT, 0, "pop of empty");

    for (int i = 0; i < total; i++) mbox_to_send.push_back(random_entry());

    // Fill to 16 and check the source is held off
    count = 0;
    for (int k = 0; k < 400 && count != 16; k++) rd(R_MBOX_COUNT, count);
    if (count != 16) fail($sformatf("mailbox reached %0d entries, expected 16", count));
    idle(40);
    expect_rd(R_MBOX_COUNT, 16, "count stays 16");
    if (mbox_sent.size() != 16) fail($sformatf("%0d entries taken while full", mbox_sent.size()));
    if (!prp_mbox_valid || prp_mbox_ready) fail("source not held off while full");
    rd(R_EVT_STATUS, status);
    if (!status[EV_MBOX]) fail("MBOX event clear while entries wait");

    // Drain in order while the source keeps filling
    while (popped < total) begin
      rd(R_MBOX_COUNT, count);
      if (count > 16) fail($sformatf("count %0d", count));
      if (count == 0) begin
        idle(5);
        continue;
      end
      m = mbox_sent[popped];
      check_head(m);
      wr(R_MBOX_POP, 1);
      popped++;
    end
    idle(10);
    expect_rd(R_MBOX_COUNT, 0, "drained count");
    rd(R_EVT_STATUS, status);
    if (status[EV_MBOX]) fail("MBOX event set while empty");
  endtask

  // ----------------------------------------------------------------------------
  // Test: queue primitives
  // ----------------------------------------------------------------------------
  task automatic run_prim(input prim_t p, output bit [1:0] result);
    bit [31:0] status;
    int        polls = 0;
    wr(R_QOP_BASE_LO, p.base[31:0]);
    wr(R_QOP_BASE_HI, p.base[63:32]);
    wr(R_QOP_SIZE, {20'h0, p.qsize});
    wr(R_QOP_ATTR, {7'h0, p.ien, 2'h0, p.iv, 6'h0, p.prio, 2'h0, p.cqid});
    wr(R_QOP_AGG, {15'h0, p.cd, p.time_, p.thr});
    wr(R_QOP_CTRL, {1'b1, 17'h0, p.qid, 5'h0, p.op});
    do begin
      rd(R_QOP_STATUS, status);
      polls++;
    end while (status[0] && polls < 200);
    if (status[0]) fail("QOP still busy");
    result = status[9:8];
  endtask

  task automatic test_qop();
    prim_t     p;
    prim_t     seen;
    bit [1:0]  result;
    bit [1:0]  expected;
    bit [31:0] status;
    abort_t    a;

    wr(R_EVT_ENABLE, 32'h1 << EV_QOP_DONE);
    for (int k = 0; k < 60; k++) begin
      p.op    = (k < 6) ? OP_CREATE_CQ : 3'($urandom % 5);
      p.qid   = (k % 17 == 5) ? 6'd0 : 6'(1 + $urandom % 8);
      p.base  = {$urandom, $urandom} & 64'hFFFF_FFFF_FFFF_F000;
      p.qsize = 12'($urandom);
      p.cqid  = 6'(1 + $urandom % 8);
      p.prio  = 2'($urandom);
      p.iv    = 6'($urandom % 33);
      p.ien   = 1'($urandom);
      p.thr   = 8'($urandom);
      p.time_ = 8'($urandom);
      p.cd    = 1'($urandom);
      expected = model_result(p);
      fetch_seq_next <= 16'($urandom);
      run_prim(p, result);
      if (result !== expected) fail($sformatf("QOP op %0d qid %0d result %0d, expected %0d",
                                              p.op, p.qid, result, expected));
      if (prims_seen.size() != 1) begin
        fail("primitive not seen once at the port");
      end else begin
        seen = prims_seen.pop_front();
        if (seen != p) fail($sformatf("primitive payload differs for op %0d", p.op));
      end
      rd(R_EVT_STATUS, status);
      if (!status[EV_QOP_DONE]) fail("QOP_DONE not raised");
      if (!fw_irq) fail("fw_irq low with QOP_DONE enabled");
      wr(R_EVT_STATUS, 32'h1 << EV_QOP_DONE);
      idle(2);
      if (fw_irq) fail("fw_irq high after clearing QOP_DONE");

      if (p.op == OP_DELETE_SQ && expected == RES_OK) begin
        if (aborts_seen.size() != 1 || delete_seq_seen.size() != 1) begin
          fail("no SQ abort for a deletion");
        end else begin
          a = aborts_seen.pop_front();
          if (a.kind != ABK_SQ || a.sqid != p.qid || a.seq != delete_seq_seen.pop_front())
            fail("SQ abort fields");
        end
      end else if (aborts_seen.size() != 0) begin
        fail("abort sent for a primitive other than a deletion");
      end
    end

    // GO while busy is ignored
    delete_drain_cycles = 80;
    p.op = OP_CREATE_CQ;
    p.qid = 6'd20;
    model_cq_valid[20] = 1'b0;
    ready_pct = 0;
    wr(R_QOP_CTRL, {1'b1, 17'h0, 6'd20, 5'h0, OP_CREATE_CQ});
    fork
      wr(R_QOP_CTRL, {1'b1, 17'h0, 6'd21, 5'h0, OP_CREATE_CQ});
      begin
        idle(10);
        ready_pct = 60;
      end
    join
    idle(30);
    expect_rd(R_QOP_CTRL, {1'b0, 17'h0, 6'd21, 5'h0, OP_CREATE_CQ}, "QOP_CTRL fields after GO while busy");
    if (prims_seen.size() != 1) fail($sformatf("%0d primitives after GO while busy", prims_seen.size()));
    prims_seen.delete();
    delete_drain_cycles = 20;
  endtask

  // ----------------------------------------------------------------------------
  // Test: firmware completions and DMA
  // ----------------------------------------------------------------------------
  task automatic test_xfer();
    cpl_t      c;
    cpl_t      cpl_expect[$];
    dma_t      d;
    dma_t      dma_expect[$];
    ret_t      r;
    bit [31:0] word;
    int        issued = 0;
    int        popped = 0;

    // Completions written back to back without polling
    for (int k = 0; k < 12; k++) begin
      c.ctx = 8'($urandom);
      c.status = 15'($urandom);
      c.dw0 = $urandom;
      c.dw1 = $urandom;
      c.nreq = 7'($urandom);
      cpl_expect.push_back(c);
      wr(R_CPL_CTX, {24'h0, c.ctx});
      wr(R_CPL_STATUS, {17'h0, c.status});
      wr(R_CPL_DW0, c.dw0);
      wr(R_CPL_DW1, c.dw1);
      wr(R_CPL_NDMA, {25'h0, c.nreq});
      wr(R_CPL_CTRL, 32'h1);
    end
    idle(30);
    expect_rd(R_CPL_CTRL, 32'h0, "FWCPL_CTRL idle");
    if (cpls_seen.size() != cpl_expect.size()) fail($sformatf("%0d completions, expected %0d",
                                                              cpls_seen.size(), cpl_expect.size()));
    while (cpls_seen.size() != 0 && cpl_expect.size() != 0) begin
      if (cpls_seen.pop_front() != cpl_expect.pop_front()) fail("completion payload");
    end

    // Dropped completion report
    cmd_fw_stray_valid <= 1'b1;
    cmd_fw_stray_ctx   <= 8'hA5;
    @(posedge clk);
    cmd_fw_stray_valid <= 1'b0;
    idle(2);
    expect_rd(R_CPL_CTRL, 32'h0000_A500, "DROP_CTX");
    rd(R_EVT_STATUS, word);
    if (!word[EV_FWCPL_DROP]) fail("FWCPL_DROP not raised");
    wr(R_EVT_STATUS, 32'h1 << EV_FWCPL_DROP);

    // DMA requests, with returns held back so 16 become outstanding
    returns_on = 1'b0;
    for (int k = 0; k < 20; k++) begin
      d.ctx = 8'($urandom);
      d.chunk = 6'($urandom);
      d.total = 19'($urandom);
      d.nbytes = 13'(1 + $urandom % 4096);
      d.buf_addr = $urandom & 32'hFFFF_F000;
      d.dir = 1'($urandom);
      wr(R_DMA_CTX, {24'h0, d.ctx});
      wr(R_DMA_TOTAL, {13'h0, d.total});
      wr(R_DMA_CHUNK, {26'h0, d.chunk});
      wr(R_DMA_BYTES, {19'h0, d.nbytes});
      wr(R_DMA_BUF, d.buf_addr | 32'h0000_0ABC);
      wr(R_DMA_DIR, {31'h0, d.dir});
      rd(R_DMA_CTRL, word);
      wr(R_DMA_CTRL, 32'h1);
      if (!word[0]) begin
        dma_expect.push_back(d);
        issued++;
      end
      // New operands while the request is offered must not change it
      wr(R_DMA_CTX, 32'h0);
      wr(R_DMA_BYTES, 32'h0);
      idle(8);
    end
    if (issued != 16) fail($sformatf("%0d DMA requests accepted before the limit, expected 16", issued));
    expect_rd(R_DMA_CTRL, 32'h1, "FWDMA_CTRL at 16 outstanding");
    if (dmas_seen.size() != 16) fail($sformatf("%0d DMA requests at the port", dmas_seen.size()));
    while (dmas_seen.size() != 0 && dma_expect.size() != 0) begin
      if (dmas_seen.pop_front() != dma_expect.pop_front()) fail("DMA request payload");
    end

    returns_on = 1'b1;
    while (popped < 16) begin
      rd(R_RET_COUNT, word);
      if (word == 0) begin
        idle(5);
        continue;
      end
      if (rets_sent.size() == 0) begin
        fail("return counted but none sent");
        break;
      end
      r = rets_sent.pop_front();
      expect_rd(R_RET, {1'b0, r.status, 2'b00, r.chunk, r.ctx}, "FWDMA_RET");
      rd(R_EVT_STATUS, word);
      if (!word[EV_DMA_RET]) fail("DMA_RET event clear with returns waiting");
      wr(R_RET_POP, 1);
      popped++;
    end
    expect_rd(R_RET_COUNT, 0, "returns drained");
    expect_rd(R_RET, 0, "empty FWDMA_RET");
    expect_rd(R_DMA_CTRL, 0, "FWDMA_CTRL after drain");
  endtask

  // ----------------------------------------------------------------------------
  // Test: abort slots
  // ----------------------------------------------------------------------------
  task automatic arm_slot(input int s, input bit [5:0] sqid, input bit [15:0] cid, input bit [15:0] seq);
    wr(R_ABT_BASE + 12'(16 * s), {10'h0, sqid, cid});
    wr(R_ABT_BASE + 12'(16 * s) + 12'h4, {16'h0, seq});
    wr(R_ABT_BASE + 12'(16 * s) + 12'h8, 32'h1);
  endtask

  task automatic expect_state(input int s, input bit [2:0] state, input string what);
    expect_rd(R_ABT_BASE + 12'(16 * s) + 12'hC, {29'h0, state}, what);
    if (fw_abort_armed[s] !== (state == ABT_ARMED)) fail($sformatf("%s: armed output", what));
  endtask

  task automatic expect_abort(input bit [1:0] kind, input bit [5:0] sqid, input bit [15:0] cid,
                              input bit [15:0] seq, input string what);
    abort_t a;
    for (int k = 0; k < 100 && aborts_seen.size() == 0; k++) @(posedge clk);
    if (aborts_seen.size() == 0) begin
      fail($sformatf("%s: no abort request", what));
      return;
    end
    a = aborts_seen.pop_front();
    if (a.kind != kind || a.sqid != sqid || a.cid != cid || a.seq != seq)
      fail($sformatf("%s: abort %0d/%0d/%h/%h, expected %0d/%0d/%h/%h", what, a.kind, a.sqid, a.cid,
                     a.seq, kind, sqid, cid, seq));
  endtask

  task automatic test_abort();
    bit [15:0] seq [4];
    bit [31:0] word;

    fetch_seq_next <= 16'hFFF0;
    idle(1);
    for (int s = 0; s < 4; s++) begin
      seq[s] = 16'hFFF0 - 16'(s);
      arm_slot(s, 6'(s + 3), 16'h100 + 16'(s), seq[s]);
      expect_abort(ABK_CID, 6'(s + 3), 16'h100 + 16'(s), seq[s], "arm");
      expect_state(s, ABT_ARMED, "armed");
      if (fw_abort_sqid_flat[s*6+:6] !== 6'(s + 3) || fw_abort_cid_flat[s*16+:16] !== 16'h100 + 16'(s) ||
          fw_abort_seq_flat[s*16+:16] !== seq[s])
        fail($sformatf("slot %0d vectors", s));
    end

    // Target writes and ARM are ignored while armed
    wr(R_ABT_BASE, 32'h003F_FFFF);
    wr(R_ABT_BASE + 12'h4, 32'hFFFF);
    wr(R_ABT_BASE + 12'h8, 32'h1);
    expect_rd(R_ABT_BASE, {10'h0, 6'd3, 16'h100}, "ID held while armed");
    idle(10);
    if (aborts_seen.size() != 0) fail("ARM of an armed slot sent an abort");

    // Reports
    abort_report(4'b0001, 1'b1);
    abort_report(4'b0010, 1'b0);
    idle(2);
    expect_state(0, ABT_ABORTED, "slot 0 aborted");
    expect_state(1, ABT_COMPLETED, "slot 1 completed");
    rd(R_EVT_STATUS, word);
    if (!word[EV_ABORT]) fail("ABORT event not raised");
    wr(R_EVT_STATUS, 32'h1 << EV_ABORT);
    abort_report(4'b0001, 1'b0);
    idle(2);
    expect_state(0, ABT_ABORTED, "second report ignored");
    rd(R_EVT_STATUS, word);
    if (word[EV_ABORT]) fail("ABORT event from an ignored report");

    // Expiry: exactly 16384 ahead stays armed, one more expires
    fetch_seq_next <= seq[2] + 16'd16384;
    idle(4);
    expect_state(2, ABT_ARMED, "16384 entries after");
    fetch_seq_next <= seq[2] + 16'd16385;
    idle(4);
    expect_state(2, ABT_EXPIRED, "expired");
    expect_state(3, ABT_EXPIRED, "older slot expired");

    // Disarm and a quick re-arm
    wr(R_ABT_BASE + 12'h8, 32'h2);
    expect_state(0, ABT_IDLE, "disarmed");
    fetch_seq_next <= 16'h0100;
    arm_slot(0, 6'd9, 16'hBEEF, 16'h00F0);
    expect_abort(ABK_CID, 6'd9, 16'hBEEF, 16'h00F0, "re-arm");
    expect_state(0, ABT_ARMED, "re-armed");
    wr(R_ABT_BASE + 12'h8, 32'h2);
    wr(R_ABT_BASE + 12'h8, 32'h1);
    expect_abort(ABK_CID, 6'd9, 16'hBEEF, 16'h00F0, "arm right after disarm");

    // Abort of kind ALL on a disable and an abrupt shutdown
    fetch_seq_next <= 16'h1234;
    idle(1);
    ctrl_event(CEV_DISABLE);
    expect_abort(ABK_ALL, 6'd0, 16'h0, 16'h1234, "disable");
    fetch_seq_next <= 16'h4321;
    idle(1);
    ctrl_event(CEV_SHN_ABRUPT);
    expect_abort(ABK_ALL, 6'd0, 16'h0, 16'h4321, "abrupt shutdown");
    ctrl_event(CEV_SHN_NORMAL);
    ctrl_event(CEV_ENABLE);
    idle(20);
    if (aborts_seen.size() != 0) fail("abort on an event that needs none");

    // All three kinds waiting at once behind a stalled back end
    wr(R_ABT_BASE + 12'h28, 32'h2);
    ready_pct = 0;
    idle(2);
    fetch_seq_next <= 16'h0A00;
    ctrl_event(CEV_DISABLE);
    fetch_seq_next <= 16'h0A01;
    ctrl_event(CEV_SHN_ABRUPT);
    qctx_evt_valid <= 1'b1;
    qctx_evt_op    <= OP_DEL_START;
    qctx_evt_qid   <= 6'd12;
    fetch_seq_next <= 16'h0A02;
    @(posedge clk);
    qctx_evt_valid <= 1'b0;
    arm_slot(2, 6'd13, 16'h7777, 16'h09FF);
    idle(10);
    ready_pct = 60;
    expect_abort(ABK_ALL, 6'd0, 16'h0, 16'h0A00, "first ALL behind a stall");
    expect_abort(ABK_ALL, 6'd0, 16'h0, 16'h0A01, "second ALL behind a stall");
    expect_abort(ABK_SQ, 6'd12, 16'h0, 16'h0A02, "SQ behind a stall");
    expect_abort(ABK_CID, 6'd13, 16'h7777, 16'h09FF, "CID behind a stall");

    // Arming one slot is not held by the quiet time of another
    begin
      int unsigned gap_saved;
      longint      arm_start;
      gap_saved   = apb_gap_pct;
      apb_gap_pct = 0;
      wr(R_ABT_BASE + 12'h18, 32'h2);
      wr(R_ABT_BASE + 12'h10, {10'h0, 6'd21, 16'h5151});
      wr(R_ABT_BASE + 12'h14, {16'h0, 16'h0A00});
      wr(R_ABT_BASE + 12'h28, 32'h2);
      arm_start = $time;
      wr(R_ABT_BASE + 12'h18, 32'h1);
      if (($time - arm_start) > 64'(4 * CLK_PERIOD))
        fail($sformatf("ARM of slot 1 took %0d cycles while slot 2 was quiet",
                       ($time - arm_start) / 64'(CLK_PERIOD)));
      expect_abort(ABK_CID, 6'd21, 16'h5151, 16'h0A00, "arm beside a quiet slot");
      expect_state(1, ABT_ARMED, "armed beside a quiet slot");
      apb_gap_pct = gap_saved;
    end
  endtask

  // ----------------------------------------------------------------------------
  // Test: fence windows
  // ----------------------------------------------------------------------------
  task automatic expect_fences(input int count, input string what);
    if (fences_seen.size() != count) begin
      fail($sformatf("%s: %0d fences, expected %0d", what, fences_seen.size(), count));
    end
    foreach (fences_seen[k]) begin
      if (fences_seen[k].sqid != 0 || fences_seen[k].cid != 0 || fences_seen[k].seq != 0)
        fail($sformatf("%s: fence with fields %0d/%h/%h", what, fences_seen[k].sqid, fences_seen[k].cid,
                       fences_seen[k].seq));
    end
    fences_seen.delete();
  endtask

  task automatic test_fence();
    bit [15:0] ref_seq;
    bit        pend_seen;

    // No window without an abort
    ready_pct = 100;
    fetch_seq_next <= 16'h1000;
    idle(2);
    fetch_seq_next <= 16'h9000;
    idle(10);
    expect_fences(0, "no abort");

    // A kind 0 opens the window, the fence follows 8192 numbers later
    ref_seq = 16'h9000;
    arm_slot(0, 6'd2, 16'h0042, 16'h8FF0);
    expect_abort(ABK_CID, 6'd2, 16'h0042, 16'h8FF0, "window opener");
    fetch_seq_next <= ref_seq + 16'd8191;
    idle(10);
    expect_fences(0, "8191 numbers after the reference");
    if (fw_befence_pend) fail("fence requested 8191 numbers after the reference");
    fetch_seq_next <= ref_seq + 16'd8192;
    idle(10);
    expect_fences(1, "8192 numbers after the reference");
    if (fw_befence_pend) fail("fence request still high after the fence was taken");

    // The window is closed, so no second fence
    fetch_seq_next <= ref_seq + 16'd20000;
    idle(10);
    expect_fences(0, "after the window closed");

    // Channel stalled: the fence waits behind a request held after it was
    // requested, and a request after the fence opens the next window
    ready_pct = 0;
    idle(2);
    kinds_seen.delete();
    ref_seq = 16'hF000;
    fetch_seq_next <= ref_seq;
    idle(1);
    ctrl_event(CEV_DISABLE);
    idle(4);
    fetch_seq_next <= ref_seq + 16'd8192;
    pend_seen = 1'b0;
    for (int k = 0; k < 10; k++) begin
      @(posedge clk);
      pend_seen |= fw_befence_pend;
    end
    if (!pend_seen) fail("no fence request with the channel stalled");
    qctx_evt_valid <= 1'b1;
    qctx_evt_op    <= OP_DEL_START;
    qctx_evt_qid   <= 6'd5;
    @(posedge clk);
    qctx_evt_valid <= 1'b0;
    idle(20);
    if (!fw_befence_pend) fail("fence request dropped while the channel is stalled");
    ready_pct = 100;
    idle(20);
    if (kinds_seen.size() != 3 || kinds_seen[0] != ABK_ALL || kinds_seen[1] != ABK_SQ ||
        kinds_seen[2] != ABK_FENCE)
      fail($sformatf("stalled order: %p", kinds_seen));
    expect_abort(ABK_ALL, 6'd0, 16'h0, ref_seq, "disable behind a stall");
    expect_abort(ABK_SQ, 6'd5, 16'h0, ref_seq + 16'd8192, "deletion behind a stall");
    expect_fences(1, "fence behind a stall");

    // Kind 0 for a number more than 16384 behind is not sent and opens no window
    ref_seq = 16'h2000;
    fetch_seq_next <= ref_seq;
    idle(2);
    arm_slot(1, 6'd7, 16'h0777, ref_seq - 16'd16385);
    idle(10);
    expect_state(1, ABT_EXPIRED, "slot armed 16385 behind");
    if (aborts_seen.size() != 0) fail("abort sent for a slot that expires at once");
    arm_slot(2, 6'd8, 16'h0888, ref_seq - 16'd16384);
    expect_abort(ABK_CID, 6'd8, 16'h0888, ref_seq - 16'd16384, "slot armed 16384 behind");
    expect_state(2, ABT_ARMED, "slot armed 16384 behind");
    fetch_seq_next <= ref_seq + 16'd8192;
    idle(10);
    expect_fences(1, "window of the slot armed 16384 behind");
    wr(R_ABT_BASE + 12'h28, 32'h2);
    wr(R_ABT_BASE + 12'h18, 32'h2);
    arm_slot(3, 6'd9, 16'h0999, ref_seq + 16'd8192 + 16'd1);
    idle(10);
    expect_state(3, ABT_EXPIRED, "slot armed one number ahead");
    if (aborts_seen.size() != 0) fail("abort sent for a slot armed ahead of the next number");
    fetch_seq_next <= ref_seq + 16'd30000;
    idle(10);
    expect_fences(0, "stale slots open no window");

    // A slot armed while a fence is requested goes out behind the fence and
    // opens the next window
    wr(R_ABT_BASE + 12'h08, 32'h2);
    wr(R_ABT_BASE + 12'h18, 32'h2);
    wr(R_ABT_BASE + 12'h28, 32'h2);
    wr(R_ABT_BASE + 12'h38, 32'h2);
    ready_pct = 0;
    idle(2);
    kinds_seen.delete();
    ref_seq = 16'hA000;
    fetch_seq_next <= ref_seq;
    idle(2);
    arm_slot(0, 6'd3, 16'h0333, ref_seq - 16'd1);
    idle(4);
    fetch_seq_next <= ref_seq + 16'd8192;
    idle(4);
    if (!fw_befence_pend) fail("no fence request behind the stalled slot abort");
    arm_slot(1, 6'd4, 16'h0444, ref_seq + 16'd8191);
    idle(4);
    ready_pct = 100;
    idle(20);
    if (kinds_seen.size() != 3 || kinds_seen[0] != ABK_CID || kinds_seen[1] != ABK_FENCE ||
        kinds_seen[2] != ABK_CID)
      fail($sformatf("slot behind a fence, order: %p", kinds_seen));
    expect_abort(ABK_CID, 6'd3, 16'h0333, ref_seq - 16'd1, "slot ahead of the fence");
    expect_abort(ABK_CID, 6'd4, 16'h0444, ref_seq + 16'd8191, "slot behind the fence");
    expect_fences(1, "fence ahead of a later slot");
    fetch_seq_next <= ref_seq + 16'd16383;
    idle(10);
    expect_fences(0, "next window before 8192 numbers");
    fetch_seq_next <= ref_seq + 16'd16384;
    idle(10);
    expect_fences(1, "next window opened by the slot behind the fence");
  endtask

  // ----------------------------------------------------------------------------
  // Test: several slots in one report
  // ----------------------------------------------------------------------------
  // Each slot of a group names the same SQID and CID with its own number, as
  // firmware arms one slot per Abort command
  task automatic arm_group(input bit [3:0] mask, input bit [5:0] sqid, input bit [15:0] cid,
                           input bit [15:0] seq);
    for (int s = 0; s < 4; s++) begin
      if (!mask[s]) continue;
      arm_slot(s, sqid, cid, seq + 16'(s));
      expect_abort(ABK_CID, sqid, cid, seq + 16'(s), $sformatf("arm slot %0d of group %b", s, mask));
    end
  endtask

  task automatic disarm_all();
    for (int s = 0; s < 4; s++) wr(R_ABT_BASE + 12'(16 * s) + 12'h8, 32'h2);
  endtask

  task automatic expect_abort_event(input bit raised, input string what);
    bit [31:0] word;
    rd(R_EVT_STATUS, word);
    if (word[EV_ABORT] !== raised) fail($sformatf("%s: ABORT event %0b", what, word[EV_ABORT]));
    wr(R_EVT_STATUS, 32'h1 << EV_ABORT);
  endtask

  // Slots of the mask move to the result. An armed bystander outside the mask
  // must stay ARMED.
  task automatic group_case(input bit [3:0] mask, input bit aborted, input string what);
    bit [3:0] bystander;
    disarm_all();
    expect_abort_event(1'b0, {what, ", before"});
    bystander = 4'b0000;
    if ($countones(mask) < 4) begin
      for (int s = 3; s >= 0; s--) if (!mask[s]) bystander = 4'(1) << s;
      arm_group(bystander, 6'd2, 16'h0BAD, 16'h2F00);
    end
    arm_group(mask, 6'd1, 16'h0042, 16'h2F80);
    abort_report(mask, aborted);
    idle(2);
    for (int s = 0; s < 4; s++) begin
      if (mask[s]) expect_state(s, aborted ? ABT_ABORTED : ABT_COMPLETED, $sformatf("%s, slot %0d", what, s));
      else if (bystander[s]) expect_state(s, ABT_ARMED, $sformatf("%s, bystander slot %0d", what, s));
      else expect_state(s, ABT_IDLE, $sformatf("%s, idle slot %0d", what, s));
    end
    expect_abort_event(1'b1, what);
  endtask

  task automatic test_abort_groups();
    fetch_seq_next <= 16'h3000;
    idle(1);

    // Two and four slots: marked, unmarked with 0007h, unmarked with another
    // status, and marked after an error recorded earlier
    group_case(4'b0011, 1'b1, "two slots marked");
    group_case(4'b0101, 1'b1, "two slots completing with 0007h");
    group_case(4'b1100, 1'b0, "two slots completing with another status");
    group_case(4'b1010, 1'b0, "two slots marked after an error");
    group_case(4'b1111, 1'b1, "four slots marked");
    group_case(4'b1111, 1'b1, "four slots completing with 0007h");
    group_case(4'b1111, 1'b0, "four slots completing with another status");
    group_case(4'b1111, 1'b0, "four slots marked after an error");

    // DISARM in the cycle of the report wins for its own slot only
    disarm_all();
    arm_group(4'b1111, 6'd1, 16'h0043, 16'h2F80);
    fork
      wr(R_ABT_BASE + 12'h28, 32'h2);
      begin
        do @(posedge clk); while (!(apb_psel && !apb_penable));
        abort_report(4'b1111, 1'b1);
      end
    join
    idle(2);
    expect_state(0, ABT_ABORTED, "report beside a DISARM, slot 0");
    expect_state(1, ABT_ABORTED, "report beside a DISARM, slot 1");
    expect_state(2, ABT_IDLE, "report beside a DISARM, disarmed slot 2");
    expect_state(3, ABT_ABORTED, "report beside a DISARM, slot 3");
    expect_abort_event(1'b1, "report beside a DISARM");

    // The report wins over an expiry in the same cycle. Slot 1 is the oldest
    // and expires when the next number is 16385 after its own.
    disarm_all();
    arm_group(4'b1101, 6'd1, 16'h0044, 16'h2F80);
    arm_slot(1, 6'd1, 16'h0044, 16'h2F00);
    expect_abort(ABK_CID, 6'd1, 16'h0044, 16'h2F00, "arm the oldest slot");
    fetch_seq_next <= 16'h2F00 + 16'd16385;
    @(posedge clk);
    abort_report(4'b1111, 1'b0);
    idle(2);
    for (int s = 0; s < 4; s++)
      expect_state(s, ABT_COMPLETED, $sformatf("report beside an expiry, slot %0d", s));
    expect_abort_event(1'b1, "report beside an expiry");
    fetch_seq_next <= 16'h3000;

    // Slots of the mask that are not ARMED do not move
    disarm_all();
    arm_group(4'b0010, 6'd1, 16'h0045, 16'h2F80);
    abort_report(4'b0110, 1'b1);
    idle(2);
    expect_state(1, ABT_ABORTED, "mask with an idle slot, armed slot 1");
    expect_state(2, ABT_IDLE, "mask with an idle slot, idle slot 2");
    expect_abort_event(1'b1, "mask with an idle slot");
    abort_report(4'b0110, 1'b0);
    idle(2);
    expect_state(1, ABT_ABORTED, "second report, slot 1");
    expect_abort_event(1'b0, "report to slots no longer armed");
  endtask

  // ----------------------------------------------------------------------------
  // Test: events, captures and interrupt
  // ----------------------------------------------------------------------------
  task automatic test_events();
    bit [2:0]  codes [7] = '{CEV_ENABLE, CEV_DISABLE, CEV_SHN_NORMAL, CEV_SHN_ABRUPT, CEV_BAD_CONFIG,
                             CEV_FATAL, CEV_DISABLED};
    bit [2:0]  states [7] = '{3'd1, 3'd2, 3'd3, 3'd4, 3'd5, 3'd5, 3'd0};
    int        bits [7] = '{6, 7, 8, 9, 10, 11, 12};
    bit [31:0] word;

    expect_rd(R_EVT_STATUS, 0, "events at reset");
    expect_rd(R_EVT_ENABLE, 0, "enable at reset");
    wr(R_EVT_ENABLE, 32'hFFFF_FFFF);
    expect_rd(R_EVT_ENABLE, 32'h0000_3FFF, "enable width");
    wr(R_EVT_ENABLE, 0);

    for (int k = 0; k < 7; k++) begin
      ctrl_event(codes[k]);
      idle(1);
      expect_rd(R_HWSTAT, {29'h0, states[k]}, $sformatf("HWSTAT after code %0d", codes[k]));
      rd(R_EVT_STATUS, word);
      if (!word[bits[k]]) fail($sformatf("event bit %0d not set", bits[k]));
      if (fw_irq) fail("fw_irq with nothing enabled");
      wr(R_EVT_ENABLE, 32'h1 << bits[k]);
      idle(2);
      if (!fw_irq) fail($sformatf("fw_irq low for bit %0d", bits[k]));
      wr(R_EVT_STATUS, 32'hFFFF_FFFF);
      idle(2);
      if (fw_irq) fail("fw_irq after W1C");
      expect_rd(R_EVT_STATUS, 0, "W1C");
      wr(R_EVT_ENABLE, 0);
    end
    while (aborts_seen.size() != 0) void'(aborts_seen.pop_front());

    // Doorbell capture keeps the first error
    doorbell_error(1'b1, 6'd7, 32'hDEAD_0001, 2'd1);
    doorbell_error(1'b0, 6'd9, 32'h0000_0002, 2'd2);
    idle(1);
    expect_rd(R_DBERR_INFO, 32'h8001_1007, "DBERR_INFO with overflow");
    expect_rd(R_DBERR_VALUE, 32'hDEAD_0001, "DBERR_VALUE");
    wr(R_EVT_STATUS, 32'h1 << EV_DB_ERR);
    expect_rd(R_DBERR_INFO, 32'h0001_1007, "overflow cleared");
    doorbell_error(1'b0, 6'd9, 32'h0000_0002, 2'd2);
    idle(1);
    expect_rd(R_DBERR_INFO, 32'h0002_0009, "rearmed capture");
    expect_rd(R_DBERR_VALUE, 32'h0000_0002, "rearmed value");
    wr(R_EVT_STATUS, 32'h1 << EV_DB_ERR);

    // Transfer error capture
    transfer_error(3'd6, 64'h0000_0001_2345_6780, 8'h42, 2'd3);
    transfer_error(3'd2, 64'h0, 8'h0, 2'd2);
    idle(1);
    expect_rd(R_ERR_INFO, 32'h8000_42D6, "ERR_INFO");
    expect_rd(R_ERR_ADDR_LO, 32'h2345_6780, "ERR_ADDR low");
    expect_rd(R_ERR_ADDR_HI, 32'h0000_0001, "ERR_ADDR high");
    wr(R_EVT_STATUS, 32'h1 << EV_XFER_ERR);
    transfer_error(3'd3, 64'hFFFF_0000_0000_1000, 8'h07, 2'd2);
    idle(1);
    expect_rd(R_ERR_INFO, 32'h0000_0783, "ERR_INFO rearmed");
    expect_rd(R_ERR_ADDR_HI, 32'hFFFF_0000, "ERR_ADDR high rearmed");

    // A new error in the cycle of the clear is kept
    fork
      wr(R_EVT_STATUS, 32'h1 << EV_XFER_ERR);
      begin
        do @(posedge clk); while (!(apb_psel && !apb_penable));
        transfer_error(3'd1, 64'h55, 8'h11, 2'd2);
      end
    join
    rd(R_EVT_STATUS, word);
    if (!word[EV_XFER_ERR]) fail("error in the clear cycle lost");
    expect_rd(R_ERR_INFO, 32'h0000_1181, "capture from the clear cycle");

    // Shutdown acknowledge is a one-cycle pulse per write of 1
    fork
      wr(R_SHN_ACK, 32'h1);
      begin
        int pulses = 0;
        repeat (12) begin
          @(posedge clk);
          if (fw_shutdown_ack) pulses++;
        end
        if (pulses != 1) fail($sformatf("%0d shutdown acknowledge pulses", pulses));
      end
    join
    wr(R_SHN_ACK, 32'h0);
    idle(3);
    if (fw_shutdown_ack) fail("acknowledge from a write of 0");
    expect_rd(R_SHN_ACK, 0, "SHN_ACK reads 0");
  endtask

  // ----------------------------------------------------------------------------
  // Test: shutdown acknowledge against the mailbox
  // ----------------------------------------------------------------------------
  int unsigned ack_pulses = 0;
  longint      ack_access_cycle;
  bit          ack_access_offered;
  longint      take_cycle;

  // First access cycle of each SHN_ACK write, and the cycle of each entry
  // handshake, both as seen at the ports
  always @(posedge clk) begin
    if (rst_n && fw_shutdown_ack) ack_pulses++;
    if (rst_n && apb_psel && apb_penable && !apb_pready && apb_pwrite && (apb_paddr == R_SHN_ACK)) begin
      ack_access_cycle   = cycle;
      ack_access_offered = prp_mbox_valid;
    end
    if (rst_n && prp_mbox_valid && prp_mbox_ready) take_cycle = cycle;
  end

  task automatic expect_hwstat(input bit [2:0] state, input string what);
    expect_rd(R_HWSTAT, {29'h0, state}, what);
  endtask

  task automatic check_ack(input int unsigned pulses_before, input bit accepted, input bit raised,
                           input string what);
    bit [31:0] status;
    idle(3);
    if (ack_pulses - pulses_before != int'(accepted)) begin
      fail($sformatf("%s: %0d acknowledge pulses, expected %0d", what, ack_pulses - pulses_before,
                     accepted));
    end
    rd(R_EVT_STATUS, status);
    if (status[EV_SHN_NORMAL] != raised) begin
      fail($sformatf("%s: SHN_NORMAL event bit %0d, expected %0d", what, status[EV_SHN_NORMAL],
                     raised));
    end
  endtask

  // SHN_NORMAL is cleared first, so the bit read afterwards comes from the write
  task automatic ack_write(input bit [31:0] data, input bit accepted, input bit raised,
                           input string what);
    int unsigned pulses_before;
    wr(R_EVT_STATUS, 32'h1 << EV_SHN_NORMAL);
    pulses_before = ack_pulses;
    wr(R_SHN_ACK, data);
    check_ack(pulses_before, accepted, raised, what);
  endtask

  task automatic load_entries(input int count);
    int target;
    target = mbox_sent.size() + count;
    for (int i = 0; i < count; i++) mbox_to_send.push_back(random_entry());
    for (int k = 0; k < 2000 && mbox_sent.size() < target && mbox_sent.size() < 16; k++) begin
      @(posedge clk);
    end
    idle(4);
  endtask

  task automatic pop_entries(input int total);
    bit [31:0] count;
    int        popped = 0;
    for (int k = 0; k < 2000 && popped < total; k++) begin
      rd(R_MBOX_COUNT, count);
      if (count == 0) begin
        idle(3);
        continue;
      end
      check_head(mbox_sent[0]);
      void'(mbox_sent.pop_front());
      wr(R_MBOX_POP, 1);
      popped++;
    end
    if (popped != total) fail($sformatf("popped %0d of %0d entries", popped, total));
    idle(4);
  endtask

  // An SHN_ACK write whose access cycle comes lead cycles after an entry is
  // offered to the empty mailbox. With lead 1 the write meets the second row
  // of the entry and with lead 2 its handshake. The offer is driven here, so
  // the source queue must be empty.
  task automatic ack_while_taking(input int lead, input bit accepted, input bit raised,
                                  input string what);
    mbox_t       m;
    int unsigned pulses_before;
    m = random_entry();
    expect_rd(R_MBOX_COUNT, 0, {what, ": mailbox empty before"});
    wr(R_EVT_STATUS, 32'h1 << EV_SHN_NORMAL);
    pulses_before = ack_pulses;
    @(posedge clk);
    prp_mbox_valid <= 1'b1;
    prp_mbox_ctx   <= m.ctx;
    prp_mbox_sqid  <= m.sqid;
    prp_mbox_seq   <= m.seq;
    prp_mbox_sqe   <= m.sqe;
    repeat (lead - 1) @(posedge clk);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b1;
    apb_paddr   <= R_SHN_ACK;
    apb_pwdata  <= 32'h1;
    @(posedge clk);
    apb_penable <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!prp_mbox_ready);
        prp_mbox_valid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!apb_pready);
        apb_psel    <= 1'b0;
        apb_penable <= 1'b0;
      end
    join
    mbox_sent.push_back(m);
    check_ack(pulses_before, accepted, raised, what);
    if (!ack_access_offered || (take_cycle - ack_access_cycle != longint'(2) - longint'(lead))) begin
      fail($sformatf("%s: write in cycle %0d, entry taken in cycle %0d", what, ack_access_cycle,
                     take_cycle));
    end
    expect_rd(R_MBOX_COUNT, 1, {what, ": entry in the mailbox"});
    pop_entries(1);
    expect_rd(R_MBOX_COUNT, 0, {what, ": mailbox empty after the pop"});
  endtask

  // Refusals during a normal shutdown, acceptance once the mailbox is empty
  task automatic test_shn_ack_normal();
    ctrl_event(CEV_ENABLE);
    ctrl_event(CEV_SHN_NORMAL);
    idle(1);
    expect_hwstat(3'd3, "HWSTAT in a normal shutdown");

    ack_write(32'h1, 1'b1, 1'b0, "empty mailbox");

    load_entries(1);
    expect_rd(R_MBOX_COUNT, 1, "one entry");
    ack_write(32'h1, 1'b0, 1'b1, "one entry held");
    ack_write(32'h0, 1'b0, 1'b0, "write of 0 with an entry held");
    ack_write(32'hFFFF_FFFE, 1'b0, 1'b0, "write without bit 0");

    // Full mailbox with one more entry waiting for room
    load_entries(16);
    for (int k = 0; k < 200 && !prp_mbox_valid; k++) @(posedge clk);
    expect_rd(R_MBOX_COUNT, 16, "full mailbox");
    if (!prp_mbox_valid) fail("no entry waiting for room");
    ack_write(32'h1, 1'b0, 1'b1, "full mailbox, entry waiting");

    // Each refusal raises the event again and interrupts firmware
    wr(R_EVT_STATUS, 32'h1 << EV_SHN_NORMAL);
    wr(R_EVT_ENABLE, 32'h1 << EV_SHN_NORMAL);
    idle(2);
    if (fw_irq) fail("fw_irq before the refusal");
    wr(R_SHN_ACK, 32'h1);
    idle(2);
    if (!fw_irq) fail("fw_irq low after a refused acknowledge");
    wr(R_EVT_STATUS, 32'h1 << EV_SHN_NORMAL);
    wr(R_EVT_ENABLE, 32'h0);

    // Refused while any entry is left, the waiting one included
    for (int left = 17; left > 0; left--) begin
      if (left <= 2 || (left % 5) == 0) begin
        ack_write(32'h1, 1'b0, 1'b1, $sformatf("%0d entries left", left));
      end
      pop_entries(1);
    end
    if (mbox_to_send.size() != 0 || prp_mbox_valid) fail("entries still waiting after the pops");
    expect_rd(R_MBOX_COUNT, 0, "mailbox empty after the pops");

    // An entry in the middle of its rows
    ack_while_taking(1, 1'b0, 1'b1, "second row of an entry");
    ack_while_taking(2, 1'b0, 1'b1, "last row of an entry");

    ack_write(32'h1, 1'b1, 1'b0, "empty mailbox after the pops");
    expect_hwstat(3'd3, "HWSTAT after the acknowledges");
  endtask

  // Outside a normal shutdown every write of 1 is passed on
  task automatic test_shn_ack_other();
    load_entries(3);
    expect_rd(R_MBOX_COUNT, 3, "three entries");
    expect_hwstat(3'd0, "HWSTAT at reset");
    ack_write(32'h1, 1'b1, 1'b0, "DISABLED, entries held");

    ctrl_event(CEV_ENABLE);
    idle(1);
    expect_hwstat(3'd1, "HWSTAT ready");
    ack_write(32'h1, 1'b1, 1'b0, "READY, entries held");

    ctrl_event(CEV_SHN_ABRUPT);
    idle(1);
    expect_hwstat(3'd4, "HWSTAT in an abrupt shutdown");
    ack_write(32'h1, 1'b1, 1'b0, "SHN_ABRUPT, entries held");
    pop_entries(3);
    expect_rd(R_MBOX_COUNT, 0, "SHN_ABRUPT, mailbox empty");
    ack_while_taking(1, 1'b1, 1'b0, "SHN_ABRUPT, second row of an entry");
    ack_while_taking(2, 1'b1, 1'b0, "SHN_ABRUPT, last row of an entry");

    // A disable during a normal shutdown ends the refusals
    ctrl_event(CEV_ENABLE);
    ctrl_event(CEV_SHN_NORMAL);
    load_entries(2);
    ack_write(32'h1, 1'b0, 1'b1, "SHN_NORMAL before the disable");
    ctrl_event(CEV_DISABLE);
    idle(1);
    expect_hwstat(3'd2, "HWSTAT disabling");
    ack_write(32'h1, 1'b1, 1'b0, "DISABLING, entries held");
    pop_entries(2);
    expect_rd(R_MBOX_COUNT, 0, "DISABLING, mailbox empty");
    ack_while_taking(2, 1'b1, 1'b0, "DISABLING, last row of an entry");

    ctrl_event(CEV_BAD_CONFIG);
    idle(1);
    expect_hwstat(3'd5, "HWSTAT failed");
    load_entries(1);
    ack_write(32'h1, 1'b1, 1'b0, "FAILED, entry held");
    pop_entries(1);
    expect_rd(R_MBOX_COUNT, 0, "FAILED, mailbox empty");
    while (aborts_seen.size() != 0) void'(aborts_seen.pop_front());
  endtask

  // ----------------------------------------------------------------------------
  // Test: SHN_ACK written around the CC write that starts a normal shutdown
  // ----------------------------------------------------------------------------
  // Inputs from csh_regs after a CC write handshaken in cycle t: the CC copy
  // changes in t + 2, the normal shutdown view is set in t + 3 and the
  // SHN_NORMAL event comes in t + 4, so HWSTAT shows it from t + 5. The sweep
  // runs to four cycles past that.
  localparam int REGS_CC_LAT   = 2;
  localparam int REGS_VIEW_LAT = 3;
  localparam int REGS_EVT_LAT  = 4;
  localparam int ACK_LAST      = REGS_EVT_LAT + 1 + 4;

  logic   cc_mark = 1'b0;
  longint cc_cycle;

  always @(posedge clk) begin
    if (rst_n && cc_mark) cc_cycle = cycle;
  end

  // The SHN_ACK write has its access phase offset cycles after cycle t
  task automatic cc_write_with_ack(input int offset, input bit [31:0] cc, input string what);
    fork
      begin
        @(posedge clk);
        cc_mark <= 1'b1;
        @(posedge clk);
        cc_mark <= 1'b0;
        repeat (REGS_CC_LAT - 1) @(posedge clk);
        regs_cc <= cc;
        repeat (REGS_VIEW_LAT - REGS_CC_LAT) @(posedge clk);
        regs_fw_shn_normal <= 1'b1;
        repeat (REGS_EVT_LAT - REGS_VIEW_LAT) @(posedge clk);
        ctrl_event(CEV_SHN_NORMAL);
      end
      begin
        repeat (offset) @(posedge clk);
        apb_psel    <= 1'b1;
        apb_penable <= 1'b0;
        apb_pwrite  <= 1'b1;
        apb_paddr   <= R_SHN_ACK;
        apb_pwdata  <= 32'h1;
        @(posedge clk);
        apb_penable <= 1'b1;
        do @(posedge clk); while (!apb_pready);
        apb_psel    <= 1'b0;
        apb_penable <= 1'b0;
      end
    join
    idle(4);
    if (ack_access_cycle - cc_cycle != longint'(offset)) begin
      fail($sformatf("%s: CC write in cycle %0d, acknowledge in cycle %0d", what, cc_cycle,
                     ack_access_cycle));
    end
  endtask

  // With an entry held every acknowledge written once the view is set is
  // refused, also before HWSTAT shows SHN_NORMAL. An earlier one is passed on
  // and csh_regs ignores it, because its shutdown had not started.
  task automatic test_shn_ack_cc_window();
    bit [31:0] cc;
    cc = 32'h0046_0001;
    for (int held = 1; held >= 0; held--) begin
      if (held != 0) load_entries(1);
      for (int offset = 0; offset <= ACK_LAST; offset++) begin
        string       what;
        int unsigned pulses_before;
        bit          refused;
        what = $sformatf("%s, acknowledge %0d cycles after the CC write",
                         (held != 0) ? "entry held" : "mailbox empty", offset);
        ctrl_event(CEV_ENABLE);
        regs_cc <= cc;
        idle(2);
        expect_hwstat(3'd1, {what, ": HWSTAT before"});
        expect_rd(R_MBOX_COUNT, held, {what, ": mailbox"});
        pulses_before = ack_pulses;
        cc_write_with_ack(offset, cc | 32'h0000_4000, what);
        refused = (held != 0) && (offset >= REGS_VIEW_LAT);
        if (ack_pulses - pulses_before != int'(!refused)) begin
          fail($sformatf("%s: %0d acknowledge pulses, expected %0d", what, ack_pulses - pulses_before,
                         !refused));
        end
        expect_hwstat(3'd3, {what, ": HWSTAT after"});
        expect_rd(R_CC, cc | 32'h0000_4000, {what, ": CC copy"});
      end
      if (held != 0) pop_entries(1);
    end

    // A disable during the shutdown ends the refusals at once, while HWSTAT
    // still shows SHN_NORMAL, and the acknowledge goes on to csh_regs
    begin
      int unsigned pulses_before;
      load_entries(1);
      ctrl_event(CEV_ENABLE);
      regs_cc <= cc;
      idle(2);
      cc_write_with_ack(ACK_LAST, cc | 32'h0000_4000, "acknowledge before the disable");
      expect_hwstat(3'd3, "disable during the shutdown: HWSTAT before");
      regs_fw_shn_normal <= 1'b0;
      @(posedge clk);
      pulses_before = ack_pulses;
      wr(R_SHN_ACK, 32'h1);
      idle(2);
      if (ack_pulses - pulses_before != 1)
        fail($sformatf("disable during the shutdown: %0d acknowledge pulses, expected 1",
                       ack_pulses - pulses_before));
      expect_hwstat(3'd3, "disable during the shutdown: HWSTAT after");
      pop_entries(1);
    end
    regs_fw_shn_normal <= 1'b0;
  endtask

  // ----------------------------------------------------------------------------
  // Test: reset in mid traffic, access in the first cycle after it
  // ----------------------------------------------------------------------------
  task automatic test_reset();
    bit [31:0] word;

    wr(R_ARB, 32'h0102_0304);
    wr(R_AGG_TICK, 32'h10);
    for (int i = 0; i < 20; i++) mbox_to_send.push_back(random_entry());
    wr(R_EVT_ENABLE, 32'h1);
    arm_slot(1, 6'd4, 16'h44, 16'h0);
    idle(30);

    // Reset in the middle of mailbox writes and an APB access
    fork
      rd(R_MBOX_COUNT, word);
      begin
        idle(1);
        @(negedge clk);
        rst_n = 1'b0;
        prp_mbox_valid = 1'b0;
        cmd_dmaret_valid = 1'b0;
      end
    join_any
    idle(3);
    disable fork;
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
    mbox_to_send.delete();
    prp_mbox_valid <= 1'b0;
    idle(3);
    if (apb_pready || fw_irq || fw_qctx_valid || fw_dma_valid || fw_cpl_valid || fw_beabort_valid ||
        prp_mbox_ready || cmd_dmaret_ready)
      fail("an output is active in reset");

    // Setup phase in the first cycle after release
    @(negedge clk);
    rst_n = 1'b1;
    apb_psel    <= 1'b1;
    apb_pwrite  <= 1'b0;
    apb_paddr   <= R_AGG_TICK;
    apb_penable <= 1'b0;
    @(posedge clk);
    apb_penable <= 1'b1;
    do @(posedge clk); while (!apb_pready);
    if (apb_prdata !== 32'd32000) fail($sformatf("first read after reset %h", apb_prdata));
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;

    mbox_sent.delete();
    aborts_seen.delete();
    expect_rd(R_MBOX_COUNT, 0, "mailbox after reset");
    expect_rd(R_ARB, 0, "ARB after reset");
    expect_rd(R_EVT_ENABLE, 0, "enable after reset");
    expect_state(1, ABT_IDLE, "slot after reset");
    expect_rd(R_RET_COUNT, 0, "returns after reset");

    // The unit works again after the reset
    mbox_to_send.push_back(random_entry());
    for (int k = 0; k < 100 && mbox_sent.size() == 0; k++) @(posedge clk);
    idle(4);
    expect_rd(R_MBOX_COUNT, 1, "entry after reset");
    if (mbox_sent.size() == 1) check_head(mbox_sent[0]);
  endtask

  // ----------------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "fw_regs";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "fw_regs":   test_regs();
      "fw_mbox":   test_mbox();
      "fw_qop":    test_qop();
      "fw_xfer":   test_xfer();
      "fw_abort":  test_abort();
      "fw_fence":  test_fence();
      "fw_abort_groups": test_abort_groups();
      "fw_events": test_events();
      "fw_reset":  test_reset();
      "fw_shn_ack_normal": test_shn_ack_normal();
      "fw_shn_ack_other":  test_shn_ack_other();
      "fw_shn_ack_cc_window": test_shn_ack_cc_window();
      default:     fail($sformatf("unknown test %s", test_name));
    endcase

    idle(10);
    $display("INFO  %0d cycles", cycle);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL %s: timeout", test_name);
    $finish;
  end

endmodule

// The top-level testbench binds its own APB checker at csh_nvme
bind csh_fw csh_apb_chk #(
    .ADDR_W(CSH_APB_AW),
    .DATA_W(CSH_REG_W)
) u_csh_fw_apb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (apb_psel),
    .penable(apb_penable),
    .pwrite (apb_pwrite),
    .paddr  (apb_paddr),
    .pwdata (apb_pwdata),
    .pready (apb_pready),
    .prdata (apb_prdata),
    .pslverr(apb_pslverr)
);
