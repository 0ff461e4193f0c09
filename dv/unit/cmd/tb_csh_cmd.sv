// ============================================================================
// tb_csh_cmd.sv
// Unit testbench for csh_cmd with a transaction model
// ============================================================================

module tb_csh_cmd;

  parameter int NUM_QUEUES = 33;
  parameter int NUM_CTX    = 256;

`include "csh_params.vh"
`include "csh_nvme_defs.vh"
`include "csh_msg.vh"

  localparam int MAX_CYCLES   = 400000;
  localparam int STALL_LIMIT  = 20000;
  localparam int STS_SQ_DEL   = 'h0008;
  localparam int CTX_SPAN     = 1 << CSH_CTX_W;

  // ----------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // ----------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic                                 cmd_idle;
  logic                                 cmd_hw_idle;
  logic                                 cmd_mbox_taken;
  logic                                 cmd_init_done;
  logic                                 fetch_cmd_ready;
  logic                                 cmd_disp_valid;
  logic [CSH_CTX_W-1:0]                 cmd_disp_ctx;
  logic [CSH_QID_W-1:0]                 cmd_disp_sqid;
  logic [CSH_SEQ_W-1:0]                 cmd_disp_seq;
  logic                                 cmd_disp_fw;
  logic [CSH_XFER_W-1:0]                cmd_disp_len;
  logic [CSH_SLOTCNT_W-1:0]             cmd_disp_chunks;
  logic [CSH_SQE_W-1:0]                 cmd_disp_sqe;
  logic                                 be_tslot_ready;
  logic                                 be_tdone_ready;
  logic                                 fw_dma_ready;
  logic                                 fw_cpl_ready;
  logic                                 cmd_fw_stray_valid;
  logic [CSH_CTX_W-1:0]                 cmd_fw_stray_ctx;
  logic                                 cmd_fw_abort_valid;
  logic [CSH_ABORT_SLOTS-1:0]           cmd_fw_abort_mask;
  logic                                 cmd_fw_abort_result;
  logic                                 cmd_chunk_valid;
  logic [CSH_CTX_W-1:0]                 cmd_chunk_ctx;
  logic [CSH_CHUNK_W-1:0]               cmd_chunk_chunk;
  logic                                 cmd_chunk_dir;
  logic [CSH_BUF_AW-1:0]                cmd_chunk_buf_addr;
  logic [CSH_CHUNK_LEN_W-1:0]           cmd_chunk_nbytes;
  logic [CSH_XFER_W-1:0]                cmd_chunk_total_len;
  logic                                 cmd_chunk_skip;
  logic                                 cmd_chunk_fw;
  logic [                  NUM_CTX-1:0] cmd_ctx_err;
  logic                                 dma_ret_ready;
  logic                                 cmd_bechunk_valid;
  logic [CSH_CTX_W-1:0]                 cmd_bechunk_ctx;
  logic [CSH_CHUNK_W-1:0]               cmd_bechunk_chunk;
  logic [CSH_BUF_AW-1:0]                cmd_bechunk_addr;
  logic                                 cmd_bechunk_err;
  logic                                 cmd_dmaret_valid;
  logic [CSH_CTX_W-1:0]                 cmd_dmaret_ctx;
  logic [CSH_CHUNK_W-1:0]               cmd_dmaret_chunk;
  logic [CSH_STATUS_W-1:0]              cmd_dmaret_status;
  logic                                 cmd_cpl_valid;
  logic [CSH_CTX_W-1:0]                 cmd_cpl_ctx;
  logic [CSH_QID_W-1:0]                 cmd_cpl_sqid;
  logic [CSH_CID_W-1:0]                 cmd_cpl_cid;
  logic [CSH_STATUS_W-1:0]              cmd_cpl_status;
  logic [CSH_DW_W-1:0]                  cmd_cpl_dw0;
  logic [CSH_DW_W-1:0]                  cmd_cpl_dw1;
  logic [CSH_QPTR_W-1:0]                cmd_cpl_slot;
  logic [CSH_SEQ_W-1:0]                 cmd_cpl_seq;
  logic [CSH_QPTR_W-1:0]                cmd_cpl_head_slot;

  logic [NUM_QUEUES-1:0]                qctx_sq_deleting;
  logic                                 regs_ctrl_stop;
  logic                                 cpl_free_valid = 1'b0;
  logic [CSH_CTX_W-1:0]                 cpl_free_ctx;
  logic [CSH_QID_W-1:0]                 cpl_free_sqid;
  logic                                 fetch_cmd_valid = 1'b0;
  logic [CSH_SQE_W-1:0]                 fetch_cmd_sqe;
  logic [CSH_QID_W-1:0]                 fetch_cmd_sqid;
  logic [CSH_SEQ_W-1:0]                 fetch_cmd_seq;
  logic [CSH_QPTR_W-1:0]                fetch_cmd_slot;
  logic [CSH_NUM_NS-1:0]                fw_ns_active;
  logic [CSH_NUM_NS-1:0]                fw_ns_lba4k;
  logic [CSH_NUM_NS*CSH_LBA_W-1:0]      fw_ns_size_flat;
  logic [CSH_ABORT_SLOTS-1:0]           fw_abort_armed;
  logic [CSH_ABORT_SLOTS*CSH_QID_W-1:0] fw_abort_sqid_flat;
  logic [CSH_ABORT_SLOTS*16-1:0]        fw_abort_cid_flat;
  logic [CSH_ABORT_SLOTS*CSH_SEQ_W-1:0] fw_abort_seq_flat;
  logic                                 cmd_disp_ready;
  logic                                 prp_mbox_valid;
  logic                                 prp_mbox_ready;
  logic                                 desc_ready;
  logic                                 be_tslot_valid = 1'b0;
  logic [CSH_CTX_W-1:0]                 be_tslot_ctx;
  logic [CSH_CHUNK_W-1:0]               be_tslot_chunk;
  logic [CSH_BUF_AW-1:0]                be_tslot_addr;
  logic                                 be_tslot_err;
  logic                                 be_tdone_valid = 1'b0;
  logic [CSH_CTX_W-1:0]                 be_tdone_ctx;
  logic [CSH_STATUS_W-1:0]              be_tdone_status;
  logic [CSH_SLOTCNT_W-1:0]             be_tdone_slots;
  logic                                 fw_dma_valid = 1'b0;
  logic [CSH_CTX_W-1:0]                 fw_dma_ctx;
  logic [CSH_CHUNK_W-1:0]               fw_dma_chunk;
  logic [CSH_XFER_W-1:0]                fw_dma_total_len;
  logic [CSH_CHUNK_LEN_W-1:0]           fw_dma_nbytes;
  logic [CSH_BUF_AW-1:0]                fw_dma_buf_addr;
  logic                                 fw_dma_dir;
  logic                                 fw_cpl_valid = 1'b0;
  logic [CSH_CTX_W-1:0]                 fw_cpl_ctx;
  logic [CSH_STATUS_W-1:0]              fw_cpl_status;
  logic [CSH_DW_W-1:0]                  fw_cpl_dw0;
  logic [CSH_DW_W-1:0]                  fw_cpl_dw1;
  logic [CSH_SLOTCNT_W-1:0]             fw_cpl_nreq;
  logic                                 cmd_chunk_ready;
  logic                                 dma_ret_valid = 1'b0;
  logic [CSH_CTX_W-1:0]                 dma_ret_ctx;
  logic [CSH_CHUNK_W-1:0]               dma_ret_chunk;
  logic                                 dma_ret_dir;
  logic [CSH_BUF_AW-1:0]                dma_ret_buf_addr;
  logic                                 dma_ret_fw;
  logic [CSH_STATUS_W-1:0]              dma_ret_status;
  logic                                 cmd_bechunk_ready;
  logic                                 cmd_dmaret_ready;
  logic                                 cmd_cpl_ready;

  csh_cmd #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_CTX   (NUM_CTX)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_idle           (cmd_idle),
      .cmd_hw_idle        (cmd_hw_idle),
      .cmd_mbox_taken     (cmd_mbox_taken),
      .cmd_init_done      (cmd_init_done),
      .fetch_cmd_ready    (fetch_cmd_ready),
      .cmd_disp_valid     (cmd_disp_valid),
      .cmd_disp_ctx       (cmd_disp_ctx),
      .cmd_disp_sqid      (cmd_disp_sqid),
      .cmd_disp_seq       (cmd_disp_seq),
      .cmd_disp_fw        (cmd_disp_fw),
      .cmd_disp_len       (cmd_disp_len),
      .cmd_disp_chunks    (cmd_disp_chunks),
      .cmd_disp_sqe       (cmd_disp_sqe),
      .be_tslot_ready     (be_tslot_ready),
      .be_tdone_ready     (be_tdone_ready),
      .fw_dma_ready       (fw_dma_ready),
      .fw_cpl_ready       (fw_cpl_ready),
      .cmd_fw_stray_valid (cmd_fw_stray_valid),
      .cmd_fw_stray_ctx   (cmd_fw_stray_ctx),
      .cmd_fw_abort_valid (cmd_fw_abort_valid),
      .cmd_fw_abort_mask  (cmd_fw_abort_mask),
      .cmd_fw_abort_result(cmd_fw_abort_result),
      .cmd_chunk_valid    (cmd_chunk_valid),
      .cmd_chunk_ctx      (cmd_chunk_ctx),
      .cmd_chunk_chunk    (cmd_chunk_chunk),
      .cmd_chunk_dir      (cmd_chunk_dir),
      .cmd_chunk_buf_addr (cmd_chunk_buf_addr),
      .cmd_chunk_nbytes   (cmd_chunk_nbytes),
      .cmd_chunk_total_len(cmd_chunk_total_len),
      .cmd_chunk_skip     (cmd_chunk_skip),
      .cmd_chunk_fw       (cmd_chunk_fw),
      .cmd_ctx_err        (cmd_ctx_err),
      .dma_ret_ready      (dma_ret_ready),
      .cmd_bechunk_valid  (cmd_bechunk_valid),
      .cmd_bechunk_ctx    (cmd_bechunk_ctx),
      .cmd_bechunk_chunk  (cmd_bechunk_chunk),
      .cmd_bechunk_addr   (cmd_bechunk_addr),
      .cmd_bechunk_err    (cmd_bechunk_err),
      .cmd_dmaret_valid   (cmd_dmaret_valid),
      .cmd_dmaret_ctx     (cmd_dmaret_ctx),
      .cmd_dmaret_chunk   (cmd_dmaret_chunk),
      .cmd_dmaret_status  (cmd_dmaret_status),
      .cmd_cpl_valid      (cmd_cpl_valid),
      .cmd_cpl_ctx        (cmd_cpl_ctx),
      .cmd_cpl_sqid       (cmd_cpl_sqid),
      .cmd_cpl_cid        (cmd_cpl_cid),
      .cmd_cpl_status     (cmd_cpl_status),
      .cmd_cpl_dw0        (cmd_cpl_dw0),
      .cmd_cpl_dw1        (cmd_cpl_dw1),
      .cmd_cpl_slot       (cmd_cpl_slot),
      .cmd_cpl_seq        (cmd_cpl_seq),
      .cmd_cpl_head_slot  (cmd_cpl_head_slot),
      .qctx_sq_deleting   (qctx_sq_deleting),
      .regs_ctrl_stop     (regs_ctrl_stop),
      .cpl_free_valid     (cpl_free_valid),
      .cpl_free_ctx       (cpl_free_ctx),
      .cpl_free_sqid      (cpl_free_sqid),
      .fetch_cmd_valid    (fetch_cmd_valid),
      .fetch_cmd_sqe      (fetch_cmd_sqe),
      .fetch_cmd_sqid     (fetch_cmd_sqid),
      .fetch_cmd_seq      (fetch_cmd_seq),
      .fetch_cmd_slot     (fetch_cmd_slot),
      .fw_ns_active       (fw_ns_active),
      .fw_ns_lba4k        (fw_ns_lba4k),
      .fw_ns_size_flat    (fw_ns_size_flat),
      .fw_abort_armed     (fw_abort_armed),
      .fw_abort_sqid_flat (fw_abort_sqid_flat),
      .fw_abort_cid_flat  (fw_abort_cid_flat),
      .fw_abort_seq_flat  (fw_abort_seq_flat),
      .cmd_disp_ready     (cmd_disp_ready),
      .be_tslot_valid     (be_tslot_valid),
      .be_tslot_ctx       (be_tslot_ctx),
      .be_tslot_chunk     (be_tslot_chunk),
      .be_tslot_addr      (be_tslot_addr),
      .be_tslot_err       (be_tslot_err),
      .be_tdone_valid     (be_tdone_valid),
      .be_tdone_ctx       (be_tdone_ctx),
      .be_tdone_status    (be_tdone_status),
      .be_tdone_slots     (be_tdone_slots),
      .fw_dma_valid       (fw_dma_valid),
      .fw_dma_ctx         (fw_dma_ctx),
      .fw_dma_chunk       (fw_dma_chunk),
      .fw_dma_total_len   (fw_dma_total_len),
      .fw_dma_nbytes      (fw_dma_nbytes),
      .fw_dma_buf_addr    (fw_dma_buf_addr),
      .fw_dma_dir         (fw_dma_dir),
      .fw_cpl_valid       (fw_cpl_valid),
      .fw_cpl_ctx         (fw_cpl_ctx),
      .fw_cpl_status      (fw_cpl_status),
      .fw_cpl_dw0         (fw_cpl_dw0),
      .fw_cpl_dw1         (fw_cpl_dw1),
      .fw_cpl_nreq        (fw_cpl_nreq),
      .prp_mbox_valid     (prp_mbox_valid),
      .prp_mbox_ready     (prp_mbox_ready),
      .cmd_chunk_ready    (cmd_chunk_ready),
      .dma_ret_valid      (dma_ret_valid),
      .dma_ret_ctx        (dma_ret_ctx),
      .dma_ret_chunk      (dma_ret_chunk),
      .dma_ret_dir        (dma_ret_dir),
      .dma_ret_buf_addr   (dma_ret_buf_addr),
      .dma_ret_fw         (dma_ret_fw),
      .dma_ret_status     (dma_ret_status),
      .cmd_bechunk_ready  (cmd_bechunk_ready),
      .be_tchunk_taken    (cmd_bechunk_valid && cmd_bechunk_ready),
      .cmd_dmaret_ready   (cmd_dmaret_ready),
      .cmd_cpl_ready      (cmd_cpl_ready)
  );

  // ----------------------------------------------------------------------------
  // Test knobs
  // ----------------------------------------------------------------------------
  string       test_name;
  int unsigned seed;
  int          num_entries;
  int          pct_bad;
  int          pct_fw;
  int          pct_flush;
  int          pct_big;
  int          pct_slot_err;
  int          pct_ret_err;
  int          pct_done_err;
  int          pct_stray;
  int          pct_fetch;
  int          pct_ready;
  int          abort_phases;
  bit          abort_groups;
  int          pct_done_abort;
  int          rate_chunks;
  int          pct_go;
  int          num_sqs;
  int          credit_limit;
  int          mbox_depth;
  int          mbox_delay_max;
  int          pct_mbox_ready;
  int          pct_mbox_pop;
  int          pm_fw_sleep;
  int          fw_sleep_min;
  int          fw_sleep_max;

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic bit chance_pm(int pm);
    return ($urandom_range(999) < pm);
  endfunction

  // ----------------------------------------------------------------------------
  // Model state
  // ----------------------------------------------------------------------------
  typedef struct {
    int          sqid;
    int          cid;
    int          seq;
    int          slot;
    bit          fw;
    bit          write;
    int          len;
    int          chunks;
    int          status;
    logic [511:0] sqe;
    int          ctx;
  } entry_t;

  typedef struct {
    bit  held;
    bit  fw;
    bit  done;
    bit  complete;
    int  cid;
    int  sqid;
    int  seq;
    bit  write;
    int  len;
    int  chunks;
    int  rcvd;
    int  ret;
    int  dslots;
    int  dstat;
    int  err;
    bit  aborted;
    int  dw0;
    int  dw1;
    int  exp_status;
    bit  exp_cpl;
  } track_t;

  typedef struct {
    int ctx;
    int chunk;
    int dir;
    int addr;
    int nbytes;
    int total;
    bit skip;
    bit fw;
  } chunk_t;

  typedef struct {
    int ctx;
    int chunk;
    int addr;
    bit err;
  } bechunk_t;

  typedef struct {
    int ctx;
    int chunk;
    int status;
  } dmaret_t;

  typedef struct {
    int ctx;
    int chunk;
    int addr;
    bit err;
  } slot_t;

  typedef struct {
    int ctx;
    int chunk;
    int dir;
    int addr;
    bit fw;
    bit skip;
    int due;
  } dma_t;

  typedef struct {
    int ctx;
    int chunk;
    int total;
    int nbytes;
    int addr;
    bit dir;
  } fwreq_t;

  typedef struct {
    int ctx;
    int sqid;
    int due;
  } free_t;

  entry_t   entries[int];
  int       disp_order[$];
  track_t   trk[CTX_SPAN];
  bit       busy[CTX_SPAN];
  int       ctx_cid[CTX_SPAN];

  chunk_t   exp_chunk[$];
  bechunk_t exp_bechunk[$];
  dmaret_t  exp_dmaret[$];
  int       exp_stray[$];
  int       exp_report[int];

  slot_t    slot_pool[$];
  int       slots_total[CTX_SPAN];
  int       slots_taken[CTX_SPAN];
  bit       done_sent[CTX_SPAN];
  bit       be_job[CTX_SPAN];
  bit       stray_hold[CTX_SPAN];
  dma_t     dma_pool[$];
  fwreq_t   fw_pool[$];
  int       fw_left[CTX_SPAN];
  int       fw_nreq[CTX_SPAN];
  bit       fw_job[CTX_SPAN];
  free_t    free_pool[$];
  int       slots_pooled[CTX_SPAN];
  int       fw_pooled[CTX_SPAN];

  int       cycle;
  int       errors;
  int       credits;
  int       issued;
  int       completed;
  int       cid_next;
  int       seq_next;
  int       last_progress;
  bit       pause;
  int       count_fail;
  int       count_disp;
  int       count_fw;
  int       count_rec_fail;
  int       count_rec_hw;
  int       count_rec_fw;
  int       count_slot;
  int       count_ret;
  int       count_abort;
  // Expected reports that name two or more slots, by slot count and kind
  localparam int REPORT_CHECK     = 0;
  localparam int REPORT_MARK      = 1;
  localparam int REPORT_CPL_ABORT = 2;
  localparam int REPORT_CPL_OTHER = 3;
  int       group_reports[CSH_ABORT_SLOTS+1][4];
  int       count_late_slot;
  int       count_normal;
  int       count_stray;
  int       count_early_done;
  int       quiet_count;
  int       phase_count;
  int       port_busy;
  int       first_accept;
  int       last_cpl;
  int       count_reorder;
  int       last_ret_chunk[CTX_SPAN];
  bit       early_offer;
  int       count_stamp;
  int       count_stamp_fail_later;
  int       count_stamp_fw_later;
  int       count_stamp_fail_beside;
  int       count_stamp_load_accept;
  int       count_stamp_load_write;

  // ----------------------------------------------------------------------------
  // Mailbox, standing in for csh_prp and csh_fw
  // ----------------------------------------------------------------------------
  // A firmware-bound dispatch is offered to the mailbox some cycles after it
  // appears (prp_mbox_valid), and csh_prp passes the mailbox ready straight
  // back as cmd_disp_ready, so the dispatch and the mailbox handshake are one.
  // Firmware pops the mailbox at random and sleeps for long stretches, so the
  // mailbox fills and firmware-bound entries wait for room. A hardware
  // dispatch sees the back-end descriptor ready.
  int       mbox_q[$];
  int       fw_sleep;
  bit       prp_armed;
  int       prp_delay;
  bit       mbox_waited;

  assign cmd_disp_ready = cmd_disp_fw ? (prp_mbox_valid && prp_mbox_ready) : desc_ready;

  // ----------------------------------------------------------------------------
  // Contexts held by the hardware path (doc/interface.rst, section 10.3)
  // ----------------------------------------------------------------------------
  // Kept from the rule, not from the RTL. A context is held from the cycle
  // the command checks take its entry. A firmware-bound one (firmware opcode,
  // checks passed, not aborted or stopped) stays held through the cycle of
  // its mailbox handshake, and is held again from the cycle of its firmware
  // completion (one that the tracker takes as the command's, not a stray).
  // Every held context leaves after the cycle of its free. hold_cnt counts
  // the contexts held at the start of the current cycle, before its
  // acceptance and firmware completion; hold_prev is the number held in the
  // previous cycle.
  //
  // cmd_hw_idle is registered, so it may be late both ways, within these
  // bounds, which are checked in every cycle:
  //  - never idle early: cmd_hw_idle is 0 in every cycle in which a context
  //    is held, except the cycle of its acceptance and the cycle of its
  //    firmware completion and the two after it (the tracker takes a firmware
  //    completion into its count two cycles after the handshake). So it falls
  //    at most 1 cycle after an acceptance and at most 3 after a firmware
  //    completion, within the 4 cycles the idle condition of a shutdown must
  //    hold (doc/interface.rst, section 10.2).
  //  - late to idle by at most 1 cycle: cmd_hw_idle is 1 in every cycle that
  //    follows a cycle with no context held.
  // fw_wait_cnt counts the firmware-bound contexts still before their
  // mailbox handshake, and cmd_hw_idle must be 0 while it is not 0.
  int       hold_cnt;
  int       hold_prev;
  int       rej1;
  int       rej2;
  int       fw_wait_cnt;
  int       count_hw_idle_checks;
  int       count_mbox_take;
  int       count_mbox_waited;
  int       count_mbox_full;
  int       count_wait_alone;
  int       count_wait_alone_runs;
  bit       wait_alone_prev;
  bit       take_prev;

  // Newest slot accepted on each SQ. Nonblocking, so the record checks of a
  // cycle see the value from before that cycle, as the stamp does.
  int       sq_newest_slot[1 << CSH_QID_W];
  bit       sq_newest_known[1 << CSH_QID_W];

  // A record keeps the stamp it had when first offered until it is taken
  int       stamp_held;
  bit       stamp_held_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_held_valid <= 1'b0;
    end else if (cmd_cpl_valid && !cmd_cpl_ready && !stamp_held_valid) begin
      stamp_held       <= sq_newest_slot[cmd_cpl_sqid];
      stamp_held_valid <= 1'b1;
    end else if (cmd_cpl_valid && cmd_cpl_ready) begin
      stamp_held_valid <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < (1 << CSH_QID_W); q++) sq_newest_known[q] <= 1'b0;
    end else if (fetch_cmd_valid && fetch_cmd_ready) begin
      sq_newest_known[fetch_cmd_sqid] <= 1'b1;
      sq_newest_slot[fetch_cmd_sqid]  <= int'(fetch_cmd_slot);
    end
  end

  // Abort configuration mirrors of the DUT inputs
  bit       ab_armed[CSH_ABORT_SLOTS];
  int       ab_sqid[CSH_ABORT_SLOTS];
  int       ab_cid[CSH_ABORT_SLOTS];
  int       ab_seq[CSH_ABORT_SLOTS];
  bit       del_sq[NUM_QUEUES];
  bit       stop;

  // Namespace table
  bit          ns_active[CSH_NUM_NS];
  bit          ns_4k[CSH_NUM_NS];
  logic [63:0] ns_size[CSH_NUM_NS];

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // ----------------------------------------------------------------------------
  // Reference checks of an entry
  // ----------------------------------------------------------------------------
  // Every matching slot reports, so the match is a mask of slots
  function automatic int abort_match(int sqid, int cid, int seq);
    int mask;
    mask = 0;
    for (int s = 0; s < CSH_ABORT_SLOTS; s++) begin
      int diff;
      diff = (ab_seq[s] - seq) & 'hFFFF;
      if (ab_armed[s] && ab_sqid[s] == sqid && ab_cid[s] == cid && diff >= 1 && diff <= 32767) begin
        mask |= 1 << s;
      end
    end
    return mask;
  endfunction

  function automatic void reference_checks(logic [511:0] sqe, int sqid, output bit fw,
                                           output int status, output int len, output int chunks);
    int          opc;
    int          psdt;
    logic [31:0] nsid;
    logic [63:0] slba;
    int          nlb;
    logic [63:0] prp1;
    logic [63:0] prp2;
    bit          rw;
    bit          flush;
    bit          ns_ok;
    int          lba_bytes;
    longint      length;
    logic [64:0] last_end;
    int          ofs;
    longint      pages;

    opc   = int'(sqe[7:0]);
    psdt  = int'(sqe[15:14]);
    nsid  = sqe[63:32];
    prp1  = sqe[255:192];
    prp2  = sqe[319:256];
    slba  = sqe[383:320];
    nlb   = int'(sqe[399:384]);
    rw    = (sqid != 0) && (opc == 1 || opc == 2);
    flush = (sqid != 0) && (opc == 0);
    fw    = !(rw || flush);
    status = 0;
    len    = 0;
    chunks = 0;
    if (fw) return;

    ns_ok = (nsid >= 1 && nsid <= CSH_NUM_NS) && ns_active[nsid-1];
    if (rw && psdt != 0) begin
      status = 'h4002;
    end else if (rw && !ns_ok) begin
      status = 'h400B;
    end else if (flush && !(ns_ok || nsid == 32'hFFFF_FFFF)) begin
      status = 'h400B;
    end else if (rw) begin
      lba_bytes = ns_4k[nsid-1] ? 4096 : 512;
      length    = (longint'(nlb) + 1) * lba_bytes;
      last_end  = {1'b0, slba} + 65'(nlb) + 65'd1;
      ofs       = int'(prp1[11:0]);
      pages     = (longint'(ofs) + length + 4095) / 4096;
      if (length > 262144) begin
        status = 'h4002;
      end else if (last_end > {1'b0, ns_size[nsid-1]}) begin
        status = 'h4080;
      end else if (prp1[1:0] != 0) begin
        status = 'h4013;
      end else if (pages == 2 && prp2[11:0] != 0) begin
        status = 'h4013;
      end else if (pages > 2 && prp2[2:0] != 0) begin
        status = 'h4013;
      end
      if (status == 0) begin
        len    = int'(length);
        chunks = int'((length + 4095) / 4096);
      end
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Entry generator
  // ----------------------------------------------------------------------------
  function automatic logic [511:0] make_entry(output int sqid);
    logic [511:0] sqe;
    int           kind;
    int           ns;
    int           max_lbas;
    int           nlb;
    logic [63:0]  slba;
    logic [63:0]  prp1;
    logic [63:0]  prp2;
    int           ofs;
    longint       length;
    longint       pages;
    int           opc;
    int           nsid;
    bit           bad;

    for (int w = 0; w < 16; w++) sqe[w*32+:32] = $urandom;

    // Throughput runs use page-aligned Reads and Writes on the 4 KiB namespace
    if (rate_chunks > 0) begin
      sqid         = $urandom_range(NUM_QUEUES - 1, 1);
      sqe[7:0]     = chance(50) ? CSH_OPC_NVM_READ : CSH_OPC_NVM_WRITE;
      sqe[15:14]   = 2'b00;
      sqe[31:16]   = 16'(cid_next);
      sqe[63:32]   = 32'd2;
      sqe[255:192] = {20'h0, 32'($urandom), 12'h000};
      sqe[319:256] = {20'h0, 32'($urandom), 12'h000};
      sqe[383:320] = 64'($urandom_range(100000));
      sqe[399:384] = 16'(rate_chunks - 1);
      return sqe;
    end

    bad  = chance(pct_bad);
    kind = $urandom_range(99);
    if (kind < pct_fw) begin
      sqid = chance(50) ? 0 : $urandom_range(NUM_QUEUES - 1, 1);
      if (sqid == 0) begin
        opc = $urandom_range(255);
      end else begin
        case ($urandom_range(4))
          0: opc = int'(CSH_OPC_NVM_COMPARE);
          1: opc = int'(CSH_OPC_NVM_DSM);
          2: opc = int'(CSH_OPC_NVM_WRITE_ZEROES);
          3: opc = 'h81;
          default: opc = int'(CSH_OPC_NVM_VERIFY);
        endcase
      end
    end else begin
      sqid = $urandom_range(NUM_QUEUES - 1, 1);
      if (kind < pct_fw + pct_flush) opc = int'(CSH_OPC_NVM_FLUSH);
      else opc = chance(50) ? int'(CSH_OPC_NVM_READ) : int'(CSH_OPC_NVM_WRITE);
    end

    // Namespace 3 is inactive in every test
    ns   = chance(50) ? 1 : (chance(50) ? 2 : 4);
    nsid = ns;
    if (bad && chance(25)) begin
      case ($urandom_range(4))
        0: nsid = 0;
        1: nsid = 3;
        2: nsid = 5 + $urandom_range(1000);
        3: nsid = 'hFFFF_FFFF;
        default: nsid = $urandom;
      endcase
    end else if (opc == int'(CSH_OPC_NVM_FLUSH) && chance(30)) begin
      nsid = 'hFFFF_FFFF;
    end

    max_lbas = ns_4k[ns-1] ? 64 : 512;
    if (chance(pct_big)) nlb = $urandom_range(max_lbas - 1);
    else nlb = $urandom_range(ns_4k[ns-1] ? 2 : 15);
    if (bad && chance(20)) nlb = max_lbas + $urandom_range(2000);

    slba = 64'($urandom_range(4000));
    if (bad && chance(20)) begin
      case ($urandom_range(2))
        0: slba = ns_size[ns-1] - 64'(nlb);
        1: slba = 64'hFFFF_FFFF_FFFF_FFFF - 64'($urandom_range(3));
        default: slba = {32'($urandom), 32'($urandom)};
      endcase
    end else if (chance(10)) begin
      slba = ns_size[ns-1] - 64'(nlb) - 64'd1;
    end

    ofs    = chance(60) ? 0 : 4 * $urandom_range(1023);
    prp1   = {20'h0, 32'($urandom), 12'h000} | 64'(ofs);
    length = (longint'(nlb) + 1) * (ns_4k[ns-1] ? 4096 : 512);
    pages  = (longint'(ofs) + length + 4095) / 4096;
    if (pages == 2) prp2 = {20'h0, 32'($urandom), 12'h000};
    else prp2 = {20'h0, 32'($urandom), 12'h000} | 64'(8 * $urandom_range(511));
    if (bad && chance(20)) begin
      case ($urandom_range(2))
        0: prp1 = prp1 | 64'($urandom_range(3, 1));
        1: prp2 = prp2 | 64'($urandom_range(4095, 1));
        default: prp2 = prp2 | 64'($urandom_range(7, 1));
      endcase
    end

    sqe[7:0]     = 8'(opc);
    sqe[15:14]   = (bad && chance(15)) ? 2'($urandom_range(3, 1)) : 2'b00;
    sqe[31:16]   = 16'(cid_next);
    sqe[63:32]   = 32'(nsid);
    sqe[255:192] = prp1;
    sqe[319:256] = prp2;
    sqe[383:320] = slba;
    sqe[399:384] = 16'(nlb);
    return sqe;
  endfunction

  // ----------------------------------------------------------------------------
  // Tracker model
  // ----------------------------------------------------------------------------
  function automatic void add_report(int mask, bit result, int kind);
    int key;
    int count;
    key = mask * 2 + int'(result);
    if (exp_report.exists(key)) exp_report[key]++;
    else exp_report[key] = 1;
    count = $countones(mask);
    if (count >= 2) group_reports[count][kind]++;
  endfunction

  // Marking at a checkpoint, then completion, as the tracker orders them. A
  // stop marks the completing operation too, because it stops every chunk.
  // A mark reports ABORTED only when its status becomes the command's first
  // error, and COMPLETED (normal) when an error was recorded before, the one
  // of the marking operation included (DR-62).
  function automatic void checkpoint_and_complete(int ctx);
    int  mask;
    bit  complete;
    bit  first;
    mask = abort_match(trk[ctx].sqid, trk[ctx].cid, trk[ctx].seq);
    complete = trk[ctx].done && (trk[ctx].rcvd == trk[ctx].ret) && (trk[ctx].ret == trk[ctx].dslots);
    if ((!complete || stop) && !trk[ctx].aborted && (mask != 0 || del_sq[trk[ctx].sqid] || stop)) begin
      trk[ctx].aborted = 1'b1;
      first = (trk[ctx].err == 0);
      if (first) trk[ctx].err = (mask != 0) ? 'h0007 : STS_SQ_DEL;
      if (mask != 0) add_report(mask, first ? CSH_ABRES_ABORTED : CSH_ABRES_NORMAL, REPORT_MARK);
    end
    if (complete) begin
      trk[ctx].complete   = 1'b1;
      trk[ctx].exp_cpl    = 1'b1;
      trk[ctx].exp_status = (trk[ctx].err != 0) ? trk[ctx].err : trk[ctx].dstat;
      // Command Abort Requested in the CQ entry, whatever DNR and M, gives ABORTED
      // A slot armed after another slot marked the command reports here too
      if ((!trk[ctx].aborted || !(del_sq[trk[ctx].sqid] || stop)) && mask != 0) begin
        if (trk[ctx].aborted) count_late_slot++;
        if ((trk[ctx].exp_status & 'h7FF) == 'h007) add_report(mask, CSH_ABRES_ABORTED, REPORT_CPL_ABORT);
        else add_report(mask, CSH_ABRES_NORMAL, REPORT_CPL_OTHER);
      end
    end
  endfunction

  function automatic void model_slot(int ctx, int chunk, int addr, bit err);
    chunk_t c;
    if (!(trk[ctx].held && !trk[ctx].fw && !trk[ctx].complete)) begin
      fail($sformatf("testbench sent a slot for context %0d not held by hardware", ctx));
      return;
    end
    trk[ctx].rcvd++;
    if (err && trk[ctx].err == 0) trk[ctx].err = 'h0281;
    checkpoint_and_complete(ctx);
    c.ctx    = ctx;
    c.chunk  = chunk;
    c.dir    = trk[ctx].write ? 1 : 0;
    c.addr   = addr;
    c.nbytes = ((chunk == trk[ctx].chunks - 1) && (trk[ctx].len % 4096 != 0)) ? trk[ctx].len % 4096 : 4096;
    c.total  = trk[ctx].len;
    c.skip   = (trk[ctx].err != 0);
    c.fw     = 1'b0;
    exp_chunk.push_back(c);
  endfunction

  function automatic void model_fwdma(fwreq_t r);
    chunk_t  c;
    dmaret_t d;
    int      ctx;
    ctx = r.ctx;
    if (!(trk[ctx].held && trk[ctx].fw && !trk[ctx].complete)) begin
      d.ctx    = ctx;
      d.chunk  = r.chunk;
      d.status = 'h0006;
      exp_dmaret.push_back(d);
      return;
    end
    trk[ctx].rcvd++;
    checkpoint_and_complete(ctx);
    c.ctx    = ctx;
    c.chunk  = r.chunk;
    c.dir    = int'(r.dir);
    c.addr   = r.addr;
    c.nbytes = r.nbytes;
    c.total  = r.total;
    c.skip   = (trk[ctx].err != 0);
    c.fw     = 1'b1;
    exp_chunk.push_back(c);
  endfunction

  function automatic void model_ret(int ctx, int chunk, int addr, bit fw, int status);
    bechunk_t b;
    dmaret_t  d;
    trk[ctx].ret++;
    if (status != 0 && trk[ctx].err == 0) trk[ctx].err = status;
    checkpoint_and_complete(ctx);
    if (fw) begin
      d.ctx    = ctx;
      d.chunk  = chunk;
      d.status = (status != 0) ? status : trk[ctx].err;
      exp_dmaret.push_back(d);
    end else begin
      b.ctx   = ctx;
      b.chunk = chunk;
      b.addr  = addr;
      b.err   = (trk[ctx].err != 0);
      exp_bechunk.push_back(b);
    end
  endfunction

  function automatic void model_done(int ctx, int status, int slots);
    trk[ctx].done   = 1'b1;
    trk[ctx].dslots = slots;
    trk[ctx].dstat  = status;
    checkpoint_and_complete(ctx);
  endfunction

  function automatic void model_fwcpl(int ctx, int status, int dw0, int dw1, int nreq);
    if (!(trk[ctx].held && trk[ctx].fw && !trk[ctx].done && !trk[ctx].complete)) begin
      exp_stray.push_back(ctx);
      return;
    end
    trk[ctx].done   = 1'b1;
    trk[ctx].dslots = nreq;
    trk[ctx].dstat  = status;
    trk[ctx].dw0    = dw0;
    trk[ctx].dw1    = dw1;
    checkpoint_and_complete(ctx);
  endfunction

  // ----------------------------------------------------------------------------
  // DUT input drive from the mirrors
  // ----------------------------------------------------------------------------
  task automatic drive_config();
    for (int s = 0; s < CSH_ABORT_SLOTS; s++) begin
      fw_abort_armed[s]                            <= ab_armed[s];
      fw_abort_sqid_flat[s*CSH_QID_W+:CSH_QID_W]   <= CSH_QID_W'(ab_sqid[s]);
      fw_abort_cid_flat[s*16+:16]                  <= 16'(ab_cid[s]);
      fw_abort_seq_flat[s*CSH_SEQ_W+:CSH_SEQ_W]    <= CSH_SEQ_W'(ab_seq[s]);
    end
    for (int q = 0; q < NUM_QUEUES; q++) qctx_sq_deleting[q] <= del_sq[q];
    regs_ctrl_stop <= stop;
    for (int n = 0; n < CSH_NUM_NS; n++) begin
      fw_ns_active[n]                       <= ns_active[n];
      fw_ns_lba4k[n]                        <= ns_4k[n];
      fw_ns_size_flat[n*CSH_LBA_W+:CSH_LBA_W] <= ns_size[n];
    end
  endtask

  // ----------------------------------------------------------------------------
  // Model reset
  // ----------------------------------------------------------------------------
  task automatic model_reset();
    entries.delete();
    disp_order.delete();
    exp_chunk.delete();
    exp_bechunk.delete();
    exp_dmaret.delete();
    exp_stray.delete();
    exp_report.delete();
    slot_pool.delete();
    dma_pool.delete();
    fw_pool.delete();
    free_pool.delete();
    for (int ctx = 0; ctx < CTX_SPAN; ctx++) begin
      trk[ctx]            = '{default: 0};
      busy[ctx]           = 1'b0;
      slots_total[ctx]    = 0;
      slots_taken[ctx]    = 0;
      done_sent[ctx]      = 1'b0;
      be_job[ctx]         = 1'b0;
      stray_hold[ctx]     = 1'b0;
      fw_left[ctx]        = 0;
      fw_nreq[ctx]        = 0;
      fw_job[ctx]         = 1'b0;
      slots_pooled[ctx]   = 0;
      fw_pooled[ctx]      = 0;
      last_ret_chunk[ctx] = -1;
    end
    issued        = 0;
    completed     = 0;
    last_progress = cycle;
    pause         = 1'b0;
    quiet_count   = 0;
  endtask

  // ----------------------------------------------------------------------------
  // Cycle model
  // ----------------------------------------------------------------------------

  // Context table port use, for the throughput runs only
  always @(posedge clk) begin
    if (!rst_n) begin
      port_busy    <= 0;
      first_accept <= -1;
      last_cpl     <= 0;
    end else begin
      if (u_dut.cmd_chk_read_s0 || u_dut.cmd_chk_write_s2) port_busy <= port_busy + 1;
      if (fetch_cmd_valid && fetch_cmd_ready && first_accept < 0) first_accept <= cycle;
      if (cmd_cpl_valid && cmd_cpl_ready) last_cpl <= cycle;
    end
  end

  // Sources drop their valids as soon as reset is asserted, as the real units do
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
        model_reset();
        credits  = credit_limit;
        cid_next = 1;
        seq_next = $urandom_range(65535);
        for (int s = 0; s < CSH_ABORT_SLOTS; s++) begin
          ab_armed[s] = 1'b0;
          ab_sqid[s]  = 0;
          ab_cid[s]   = 0;
          ab_seq[s]   = 0;
        end
        for (int q = 0; q < NUM_QUEUES; q++) del_sq[q] = 1'b0;
        stop = 1'b0;
        fetch_cmd_valid   <= 1'b0;
        fetch_cmd_sqe     <= '0;
        fetch_cmd_sqid    <= '0;
        fetch_cmd_seq     <= '0;
        fetch_cmd_slot    <= '0;
        be_tslot_valid    <= 1'b0;
        be_tslot_ctx      <= '0;
        be_tslot_chunk    <= '0;
        be_tslot_addr     <= '0;
        be_tslot_err      <= 1'b0;
        be_tdone_valid    <= 1'b0;
        be_tdone_ctx      <= '0;
        be_tdone_status   <= '0;
        be_tdone_slots    <= '0;
        fw_dma_valid      <= 1'b0;
        fw_dma_ctx        <= '0;
        fw_dma_chunk      <= '0;
        fw_dma_total_len  <= '0;
        fw_dma_nbytes     <= '0;
        fw_dma_buf_addr   <= '0;
        fw_dma_dir        <= 1'b0;
        fw_cpl_valid      <= 1'b0;
        fw_cpl_ctx        <= '0;
        fw_cpl_status     <= '0;
        fw_cpl_dw0        <= '0;
        fw_cpl_dw1        <= '0;
        fw_cpl_nreq       <= '0;
        dma_ret_valid     <= 1'b0;
        dma_ret_ctx       <= '0;
        dma_ret_chunk     <= '0;
        dma_ret_dir       <= 1'b0;
        dma_ret_buf_addr  <= '0;
        dma_ret_fw        <= 1'b0;
        dma_ret_status    <= '0;
        cpl_free_valid    <= 1'b0;
        cpl_free_ctx      <= '0;
        cpl_free_sqid     <= '0;
        desc_ready        <= 1'b0;
        prp_mbox_valid    <= 1'b0;
        prp_mbox_ready    <= 1'b0;
        mbox_q.delete();
        fw_sleep          = 0;
        prp_armed         = 1'b0;
        prp_delay         = 0;
        mbox_waited       = 1'b0;
        hold_cnt          = 0;
        hold_prev         = 0;
        rej1              = 0;
        rej2              = 0;
        fw_wait_cnt       = 0;
        wait_alone_prev   = 1'b0;
        take_prev         = 1'b0;
        cmd_chunk_ready   <= 1'b0;
        cmd_bechunk_ready <= 1'b0;
        cmd_dmaret_ready  <= 1'b0;
        cmd_cpl_ready     <= 1'b0;
        drive_config();
    end else begin
      bit acc_now;
      bit acc_fw_now;
      bit rej_now;
      bit take_now;
      int held_now;

      cycle++;
      acc_now    = 1'b0;
      acc_fw_now = 1'b0;
      rej_now    = 1'b0;
      take_now   = prp_mbox_valid && prp_mbox_ready;

      // Entries from fetch
      if (fetch_cmd_valid && fetch_cmd_ready) begin
        entry_t e;
        int     mask;
        e.sqid = int'(fetch_cmd_sqid);
        e.cid  = int'(fetch_cmd_sqe[31:16]);
        e.seq  = int'(fetch_cmd_seq);
        e.slot = int'(fetch_cmd_slot);
        e.sqe  = fetch_cmd_sqe;
        e.ctx  = -1;
        reference_checks(fetch_cmd_sqe, e.sqid, e.fw, e.status, e.len, e.chunks);
        e.write = (e.sqe[7:0] == CSH_OPC_NVM_WRITE);
        mask = abort_match(e.sqid, e.cid, e.seq);
        if (e.status != 0) begin
          if (mask != 0) add_report(mask, CSH_ABRES_NORMAL, REPORT_CHECK);
        end else if (mask != 0) begin
          e.status = 'h0007;
          add_report(mask, CSH_ABRES_ABORTED, REPORT_CHECK);
        end else if (del_sq[e.sqid] || stop) begin
          e.status = STS_SQ_DEL;
        end
        if (e.status == 0) disp_order.push_back(e.cid);
        else e.len = 0;
        acc_now    = 1'b1;
        acc_fw_now = e.fw && (e.status == 0);
        entries[e.cid] = e;
        fetch_cmd_valid <= 1'b0;
        last_progress = cycle;
      end

      // Dispatch
      if (cmd_disp_valid && cmd_disp_ready) begin
        int     cid;
        int     ctx;
        entry_t e;
        ctx = int'(cmd_disp_ctx);
        if (disp_order.size() == 0) begin
          fail("dispatch with no entry expected");
        end else begin
          cid = disp_order.pop_front();
          e = entries[cid];
          if (cmd_disp_sqe !== e.sqe || int'(cmd_disp_sqid) != e.sqid || int'(cmd_disp_seq) != e.seq ||
              cmd_disp_fw != e.fw || int'(cmd_disp_len) != e.len || int'(cmd_disp_chunks) != e.chunks)
            fail($sformatf("dispatch of CID %0d: fw %0b len %0d chunks %0d, expected fw %0b len %0d chunks %0d",
                           cid, cmd_disp_fw, cmd_disp_len, cmd_disp_chunks, e.fw, e.len, e.chunks));
          if (ctx >= NUM_CTX || busy[ctx]) fail($sformatf("dispatch to context %0d already in use", ctx));
          busy[ctx] = 1'b1;
          ctx_cid[ctx] = cid;
          entries[cid].ctx = ctx;
          trk[ctx] = '{default: 0};
          last_ret_chunk[ctx] = -1;
          trk[ctx].held   = 1'b1;
          trk[ctx].fw     = e.fw;
          trk[ctx].cid    = e.cid;
          trk[ctx].sqid   = e.sqid;
          trk[ctx].seq    = e.seq;
          trk[ctx].write  = e.write;
          trk[ctx].len    = e.len;
          trk[ctx].chunks = e.chunks;
          count_disp++;
          if (e.fw) begin
            count_fw++;
            if (!take_now) fail($sformatf("firmware dispatch of context %0d without a mailbox handshake", ctx));
            if (mbox_q.size() >= mbox_depth) fail("mailbox handshake with the mailbox full");
            mbox_q.push_back(ctx);
          end else begin
            int order[$];
            be_job[ctx]      = 1'b1;
            slots_total[ctx] = e.chunks;
            slots_taken[ctx] = 0;
            done_sent[ctx]   = 1'b0;
            order.delete();
            for (int k = 0; k < e.chunks; k++) order.push_back(k);
            order.shuffle();
            foreach (order[k]) begin
              slot_t s;
              s.ctx   = ctx;
              s.chunk = order[k];
              s.addr  = 32'($urandom) & 32'hFFFF_F000;
              s.err   = chance(pct_slot_err);
              slot_pool.push_back(s);
              slots_pooled[ctx]++;
            end
          end
        end
        last_progress = cycle;
      end
      if (take_now && !(cmd_disp_valid && cmd_disp_ready && cmd_disp_fw))
        fail("mailbox handshake without a firmware dispatch");

      // Tracker inputs, in the order the DUT takes them
      if (be_tslot_valid && be_tslot_ready) begin
        model_slot(int'(be_tslot_ctx), int'(be_tslot_chunk), int'(be_tslot_addr), be_tslot_err);
        last_progress = cycle;
        slots_taken[be_tslot_ctx]++;
        be_tslot_valid <= 1'b0;
        count_slot++;
      end
      if (dma_ret_valid && dma_ret_ready) begin
        if (int'(dma_ret_chunk) < last_ret_chunk[dma_ret_ctx]) count_reorder++;
        last_ret_chunk[dma_ret_ctx] = int'(dma_ret_chunk);
        model_ret(int'(dma_ret_ctx), int'(dma_ret_chunk), int'(dma_ret_buf_addr), dma_ret_fw,
                  int'(dma_ret_status));
        dma_ret_valid <= 1'b0;
        count_ret++;
      end
      if (be_tdone_valid && be_tdone_ready) begin
        if (trk[be_tdone_ctx].rcvd < int'(be_tdone_slots)) count_early_done++;
        model_done(int'(be_tdone_ctx), int'(be_tdone_status), int'(be_tdone_slots));
        be_tdone_valid <= 1'b0;
      end
      if (fw_dma_valid && fw_dma_ready) begin
        fwreq_t r;
        r.ctx    = int'(fw_dma_ctx);
        r.chunk  = int'(fw_dma_chunk);
        r.total  = int'(fw_dma_total_len);
        r.nbytes = int'(fw_dma_nbytes);
        r.addr   = int'(fw_dma_buf_addr);
        r.dir    = fw_dma_dir;
        if (trk[r.ctx].held && trk[r.ctx].fw) fw_left[r.ctx]--;
        if (stray_hold[r.ctx]) stray_hold[r.ctx] = 1'b0;
        model_fwdma(r);
        fw_dma_valid <= 1'b0;
      end
      if (fw_cpl_valid && fw_cpl_ready) begin
        rej_now = trk[fw_cpl_ctx].held && trk[fw_cpl_ctx].fw && !trk[fw_cpl_ctx].done &&
                  !trk[fw_cpl_ctx].complete;
        if (stray_hold[fw_cpl_ctx]) stray_hold[fw_cpl_ctx] = 1'b0;
        model_fwcpl(int'(fw_cpl_ctx), int'(fw_cpl_status), int'(fw_cpl_dw0), int'(fw_cpl_dw1),
                    int'(fw_cpl_nreq));
        fw_cpl_valid <= 1'b0;
      end

      // Outputs against the model
      if (cmd_chunk_valid && cmd_chunk_ready) begin
        chunk_t c;
        dma_t   d;
        if (exp_chunk.size() == 0) begin
          fail("chunk with none expected");
        end else begin
          c = exp_chunk.pop_front();
          if (int'(cmd_chunk_ctx) != c.ctx || int'(cmd_chunk_chunk) != c.chunk ||
              int'(cmd_chunk_dir) != c.dir || int'(cmd_chunk_buf_addr) != c.addr ||
              int'(cmd_chunk_nbytes) != c.nbytes || int'(cmd_chunk_total_len) != c.total ||
              cmd_chunk_skip != c.skip || cmd_chunk_fw != c.fw)
            fail($sformatf("chunk ctx %0d chunk %0d nbytes %0d total %0d skip %0b fw %0b, expected ctx %0d chunk %0d nbytes %0d total %0d skip %0b fw %0b",
                           cmd_chunk_ctx, cmd_chunk_chunk, cmd_chunk_nbytes, cmd_chunk_total_len,
                           cmd_chunk_skip, cmd_chunk_fw, c.ctx, c.chunk, c.nbytes, c.total, c.skip, c.fw));
        end
        d.ctx   = int'(cmd_chunk_ctx);
        d.chunk = int'(cmd_chunk_chunk);
        d.dir   = int'(cmd_chunk_dir);
        d.addr  = int'(cmd_chunk_buf_addr);
        d.fw    = cmd_chunk_fw;
        d.skip  = cmd_chunk_skip;
        d.due   = cycle + ((cmd_chunk_skip || rate_chunks > 0) ? 1 : $urandom_range(60, 2));
        dma_pool.push_back(d);
      end

      if (cmd_bechunk_valid && cmd_bechunk_ready) begin
        bechunk_t b;
        if (exp_bechunk.size() == 0) begin
          fail("back-end chunk with none expected");
        end else begin
          b = exp_bechunk.pop_front();
          if (int'(cmd_bechunk_ctx) != b.ctx || int'(cmd_bechunk_chunk) != b.chunk ||
              int'(cmd_bechunk_addr) != b.addr || cmd_bechunk_err != b.err)
            fail($sformatf("back-end chunk ctx %0d chunk %0d err %0b, expected ctx %0d chunk %0d err %0b",
                           cmd_bechunk_ctx, cmd_bechunk_chunk, cmd_bechunk_err, b.ctx, b.chunk, b.err));
        end
      end

      if (cmd_dmaret_valid && cmd_dmaret_ready) begin
        dmaret_t d;
        if (exp_dmaret.size() == 0) begin
          fail("firmware return with none expected");
        end else begin
          d = exp_dmaret.pop_front();
          if (int'(cmd_dmaret_ctx) != d.ctx || int'(cmd_dmaret_chunk) != d.chunk ||
              int'(cmd_dmaret_status) != d.status)
            fail($sformatf("firmware return ctx %0d chunk %0d status %h, expected ctx %0d chunk %0d status %h",
                           cmd_dmaret_ctx, cmd_dmaret_chunk, cmd_dmaret_status, d.ctx, d.chunk, d.status));
        end
      end

      if (cmd_cpl_valid && cmd_cpl_ready) begin
        int     cid;
        int     ctx;
        free_t  f;
        cid = int'(cmd_cpl_cid);
        ctx = int'(cmd_cpl_ctx);
        if (!sq_newest_known[cmd_cpl_sqid] ||
            int'(cmd_cpl_head_slot) != (stamp_held_valid ? stamp_held : sq_newest_slot[cmd_cpl_sqid]))
          fail($sformatf("CID %0d record of SQ %0d stamped with slot %0d, newest accepted slot when offered is %0d",
                         cid, cmd_cpl_sqid, cmd_cpl_head_slot,
                         stamp_held_valid ? stamp_held : sq_newest_slot[cmd_cpl_sqid]));
        count_stamp++;
        if (entries.exists(cid) &&
            (int'(cmd_cpl_slot) != entries[cid].slot || int'(cmd_cpl_seq) != entries[cid].seq)) begin
          fail($sformatf("CID %0d record carries slot %0d seq %0d, expected slot %0d seq %0d", cid,
                         cmd_cpl_slot, cmd_cpl_seq, entries[cid].slot, entries[cid].seq));
        end
        if (!entries.exists(cid)) begin
          fail($sformatf("completion for unknown CID %0d", cid));
        end else if (entries[cid].ctx < 0) begin
          // Completed at allocation
          if (int'(cmd_cpl_status) != entries[cid].status || int'(cmd_cpl_sqid) != entries[cid].sqid ||
              cmd_cpl_dw0 != 0 || cmd_cpl_dw1 != 0)
            fail($sformatf("CID %0d completed with status %h, expected %h", cid, cmd_cpl_status,
                           entries[cid].status));
          if (ctx >= NUM_CTX || busy[ctx]) fail($sformatf("failed entry got context %0d in use", ctx));
          busy[ctx] = 1'b1;
          entries[cid].ctx = ctx;
          count_fail++;
          count_rec_fail++;
          if (cmd_cpl_head_slot != cmd_cpl_slot) count_stamp_fail_later++;
          if (fetch_cmd_valid && fetch_cmd_ready && fetch_cmd_sqid == cmd_cpl_sqid)
            count_stamp_fail_beside++;
        end else begin
          if (entries[cid].ctx != ctx || !trk[ctx].exp_cpl)
            fail($sformatf("completion of CID %0d on context %0d not expected", cid, ctx));
          else if (int'(cmd_cpl_status) != trk[ctx].exp_status || int'(cmd_cpl_sqid) != trk[ctx].sqid ||
                   int'(cmd_cpl_dw0) != (trk[ctx].fw ? trk[ctx].dw0 : 0) ||
                   int'(cmd_cpl_dw1) != (trk[ctx].fw ? trk[ctx].dw1 : 0))
            fail($sformatf("CID %0d completed with status %h dw0 %h, expected %h dw0 %h", cid,
                           cmd_cpl_status, cmd_cpl_dw0, trk[ctx].exp_status, trk[ctx].dw0));
          trk[ctx].exp_cpl = 1'b0;
          trk[ctx].held    = 1'b0;
          if (trk[ctx].fw) count_rec_fw++;
          else count_rec_hw++;
          if (trk[ctx].fw && cmd_cpl_head_slot != cmd_cpl_slot) count_stamp_fw_later++;
        end
        completed++;
        f.ctx  = ctx;
        f.sqid = int'(cmd_cpl_sqid);
        f.due  = cycle + $urandom_range(40, 1);
        free_pool.push_back(f);
        last_progress = cycle;
      end

      if (cmd_fw_stray_valid) begin
        if (exp_stray.size() == 0 || exp_stray[0] != int'(cmd_fw_stray_ctx))
          fail($sformatf("stray firmware completion for context %0d not expected", cmd_fw_stray_ctx));
        else void'(exp_stray.pop_front());
        count_stray++;
      end

      if (cmd_fw_abort_valid) begin
        int key;
        key = int'(cmd_fw_abort_mask) * 2 + int'(cmd_fw_abort_result);
        if (!exp_report.exists(key) || exp_report[key] == 0)
          fail($sformatf("abort slots %b reported %0d unexpectedly", cmd_fw_abort_mask, cmd_fw_abort_result));
        else exp_report[key]--;
        if (cmd_fw_abort_result == CSH_ABRES_ABORTED) count_abort++;
        else count_normal++;
      end

      // Contexts held by the hardware path against cmd_hw_idle
      held_now = hold_cnt + int'(acc_now) + int'(rej_now);
      count_hw_idle_checks++;
      if (cmd_hw_idle && (hold_cnt - rej1 - rej2) > 0)
        fail($sformatf("cmd_hw_idle high with %0d contexts held by the hardware path (%0d before their mailbox handshake)",
                       hold_cnt, fw_wait_cnt));
      if (cmd_hw_idle && fw_wait_cnt > 0)
        fail($sformatf("cmd_hw_idle high while %0d firmware-bound entries wait for their mailbox handshake",
                       fw_wait_cnt));
      if (!cmd_hw_idle && hold_prev == 0)
        fail("cmd_hw_idle low after a cycle with no context held by the hardware path");
      if (prp_mbox_valid && !prp_mbox_ready) begin
        mbox_waited = 1'b1;
        if (mbox_q.size() >= mbox_depth) count_mbox_full++;
      end
      if (fw_wait_cnt > 0 && hold_cnt == fw_wait_cnt && prp_mbox_valid && !prp_mbox_ready) begin
        count_wait_alone++;
        if (!wait_alone_prev) count_wait_alone_runs++;
        wait_alone_prev = 1'b1;
      end else begin
        wait_alone_prev = 1'b0;
      end
      if (take_now) begin
        count_mbox_take++;
        if (mbox_waited) count_mbox_waited++;
        mbox_waited = 1'b0;
        prp_armed   = 1'b0;
        if (fw_wait_cnt == 0) fail("mailbox handshake with no firmware-bound entry waiting");
      end
      // cmd_mbox_taken tells csh_regs of each mailbox handshake, one cycle late
      if (cmd_mbox_taken !== take_prev)
        fail($sformatf("cmd_mbox_taken %0b, mailbox handshake in the previous cycle %0b", cmd_mbox_taken,
                       take_prev));
      take_prev   = take_now;
      hold_prev   = held_now;
      hold_cnt    = held_now - int'(take_now) - int'(cpl_free_valid);
      fw_wait_cnt = fw_wait_cnt + int'(acc_fw_now) - int'(take_now);
      rej2        = rej1;
      rej1        = int'(rej_now);
      if (hold_cnt < 0) fail("more contexts left the hardware path than entered it");

      // Stamp cases of the registered row write
      if (u_dut.u_stamp.cmd_load && u_dut.u_stamp.cmd_alloc_hit) count_stamp_load_accept++;
      if (u_dut.u_stamp.cmd_load && u_dut.u_stamp.cmd_wr_hit && !u_dut.u_stamp.cmd_alloc_hit)
        count_stamp_load_write++;

      // Frees, one per cycle
      cpl_free_valid <= 1'b0;
      if (free_pool.size() > 0 && free_pool[0].due <= cycle) begin
        free_t f;
        f = free_pool.pop_front();
        cpl_free_valid <= 1'b1;
        cpl_free_ctx   <= CSH_CTX_W'(f.ctx);
        cpl_free_sqid  <= CSH_QID_W'(f.sqid);
        busy[f.ctx]    = 1'b0;
        be_job[f.ctx]  = 1'b0;
        fw_job[f.ctx]  = 1'b0;
        credits++;
      end

      // Quiet points for changes of the abort configuration
      if (abort_phases > 0 && !pause && (cycle % 1500) == 700 && issued < num_entries) begin
        pause = 1'b1;
        quiet_count = 0;
      end
      if (pause) begin
        if (!fetch_cmd_valid && !be_tslot_valid && !be_tdone_valid && !fw_dma_valid &&
            !fw_cpl_valid && !dma_ret_valid)
          quiet_count++;
        // Firmware still makes room in a full mailbox. Otherwise a
        // firmware-bound entry at the checks holds fetch valid and the pause
        // never ends.
        if (prp_mbox_valid && mbox_q.size() >= mbox_depth) start_fw_job(mbox_q.pop_front());
        if (quiet_count == 6) begin
          change_aborts();
          drive_config();
        end
        if (quiet_count == 8) pause = 1'b0;
      end

      // New drive values
      if (!pause) begin
        drive_fetch();
        drive_slot();
        drive_done();
        drive_dma();
        drive_fw();
      end
      drive_prp();
      desc_ready        <= chance(pct_ready);
      cmd_chunk_ready   <= chance(pct_ready);
      cmd_bechunk_ready <= chance(pct_ready);
      cmd_dmaret_ready  <= chance(pct_ready);
      cmd_cpl_ready     <= chance(pct_ready);
    end
  end

  // ----------------------------------------------------------------------------
  // Drivers
  // ----------------------------------------------------------------------------
  task automatic drive_fetch();
    if ((!fetch_cmd_valid || fetch_cmd_ready) && (cmd_init_done || early_offer) && issued < num_entries &&
        credits > 0 &&
        chance(pct_fetch)) begin
      int sqid;
      logic [511:0] sqe;
      sqe = make_entry(sqid);
      if (num_sqs > 0 && sqid > num_sqs) sqid = 1 + sqid % num_sqs;
      fetch_cmd_valid <= 1'b1;
      fetch_cmd_sqe   <= sqe;
      fetch_cmd_sqid  <= CSH_QID_W'(sqid);
      fetch_cmd_seq   <= CSH_SEQ_W'(seq_next);
      fetch_cmd_slot  <= CSH_QPTR_W'($urandom);
      seq_next = (seq_next + 1) & 'hFFFF;
      cid_next++;
      issued++;
      credits--;
    end
  endtask

  task automatic drive_slot();
    if ((!be_tslot_valid || be_tslot_ready) && slot_pool.size() > 0 && chance(pct_go)) begin
      int    pick;
      slot_t s;
      pick = (rate_chunks > 0) ? 0 : $urandom_range(slot_pool.size() - 1);
      s = slot_pool[pick];
      slot_pool.delete(pick);
      slots_pooled[s.ctx]--;
      be_tslot_valid <= 1'b1;
      be_tslot_ctx   <= CSH_CTX_W'(s.ctx);
      be_tslot_chunk <= CSH_CHUNK_W'(s.chunk);
      be_tslot_addr  <= CSH_BUF_AW'(s.addr);
      be_tslot_err   <= s.err;
    end
  endtask

  // A slot leaves the pool when it is offered, so a done may go out while the
  // last slot is still offered and not yet taken
  task automatic drive_done();
    if ((!be_tdone_valid || be_tdone_ready) && chance(pct_go)) begin
      int start;
      start = $urandom_range(NUM_CTX - 1);
      for (int k = 0; k < NUM_CTX; k++) begin
        int ctx;
        ctx = (start + k) % NUM_CTX;
        if (be_job[ctx] && !done_sent[ctx] && !stray_hold[ctx] && slots_pooled[ctx] == 0) begin
          done_sent[ctx]  = 1'b1;
          be_tdone_valid  <= 1'b1;
          be_tdone_ctx    <= CSH_CTX_W'(ctx);
          be_tdone_status <= chance(pct_done_err)   ? 15'h0281 :
                             chance(pct_done_abort) ? (chance(50) ? 15'h0007 : 15'h4007) : 15'h0000;
          be_tdone_slots  <= CSH_SLOTCNT_W'(slots_total[ctx]);
          break;
        end
      end
    end
  endtask

  // Chunks return in any order once their time has come
  task automatic drive_dma();
    if ((!dma_ret_valid || dma_ret_ready) && dma_pool.size() > 0 && chance(pct_go)) begin
      int   pick;
      dma_t d;
      pick = $urandom_range(dma_pool.size() - 1);
      d = dma_pool[pick];
      if (d.due <= cycle) begin
        dma_pool.delete(pick);
        dma_ret_valid    <= 1'b1;
        dma_ret_ctx      <= CSH_CTX_W'(d.ctx);
        dma_ret_chunk    <= CSH_CHUNK_W'(d.chunk);
        dma_ret_dir      <= 1'(d.dir);
        dma_ret_buf_addr <= CSH_BUF_AW'(d.addr);
        dma_ret_fw       <= d.fw;
        dma_ret_status   <= (!d.skip && chance(pct_ret_err)) ? 15'h0004 : 15'h0000;
      end
    end
  endtask

  task automatic drive_fw();
    // Mailbox pops, with stretches in which firmware pops nothing
    if (fw_sleep > 0) begin
      fw_sleep--;
    end else if (mbox_q.size() > 0 && chance_pm(pm_fw_sleep)) begin
      fw_sleep = $urandom_range(fw_sleep_max, fw_sleep_min);
    end else if (mbox_q.size() > 0 && chance(pct_mbox_pop)) begin
      start_fw_job(mbox_q.pop_front());
    end

    // Requests
    if ((!fw_dma_valid || fw_dma_ready) && chance(40)) begin
      if (fw_pool.size() > 0) begin
        int     pick;
        fwreq_t r;
        pick = $urandom_range(fw_pool.size() - 1);
        r = fw_pool[pick];
        fw_pool.delete(pick);
        fw_pooled[r.ctx]--;
        fw_dma_valid     <= 1'b1;
        fw_dma_ctx       <= CSH_CTX_W'(r.ctx);
        fw_dma_chunk     <= CSH_CHUNK_W'(r.chunk);
        fw_dma_total_len <= CSH_XFER_W'(r.total);
        fw_dma_nbytes    <= CSH_CHUNK_LEN_W'(r.nbytes);
        fw_dma_buf_addr  <= CSH_BUF_AW'(r.addr);
        fw_dma_dir       <= r.dir;
      end else if (chance(pct_stray)) begin
        int ctx;
        ctx = stray_target();
        if (ctx >= 0) begin
          stray_hold[ctx] = 1'b1;
          fw_dma_valid     <= 1'b1;
          fw_dma_ctx       <= CSH_CTX_W'(ctx);
          fw_dma_chunk     <= CSH_CHUNK_W'($urandom_range(63));
          fw_dma_total_len <= CSH_XFER_W'(4096);
          fw_dma_nbytes    <= CSH_CHUNK_LEN_W'(512);
          fw_dma_buf_addr  <= 32'h0001_0000;
          fw_dma_dir       <= 1'b0;
        end
      end
    end

    // Completions once every request has at least been offered
    if ((!fw_cpl_valid || fw_cpl_ready) && chance(40)) begin
      int start;
      bit sent;
      sent  = 1'b0;
      start = $urandom_range(NUM_CTX - 1);
      for (int k = 0; k < NUM_CTX && !sent; k++) begin
        int ctx;
        ctx = (start + k) % NUM_CTX;
        if (fw_job[ctx] && fw_pooled[ctx] == 0 &&
            (fw_left[ctx] == 0 || (fw_left[ctx] == 1 && fw_dma_valid && int'(fw_dma_ctx) == ctx))) begin
          fw_job[ctx]   = 1'b0;
          fw_cpl_valid  <= 1'b1;
          fw_cpl_ctx    <= CSH_CTX_W'(ctx);
          fw_cpl_status <= chance(20) ? 15'h4002 : chance(pct_done_abort) ? 15'h0007 : 15'h0000;
          fw_cpl_dw0    <= $urandom;
          fw_cpl_dw1    <= $urandom;
          fw_cpl_nreq   <= CSH_SLOTCNT_W'(fw_nreq[ctx]);
          sent = 1'b1;
        end
      end
      if (!sent && chance(pct_stray)) begin
        int ctx;
        ctx = stray_target();
        if (ctx >= 0) begin
          stray_hold[ctx] = 1'b1;
          fw_cpl_valid  <= 1'b1;
          fw_cpl_ctx    <= CSH_CTX_W'(ctx);
          fw_cpl_status <= 15'h0000;
          fw_cpl_dw0    <= 32'h0;
          fw_cpl_dw1    <= 32'h0;
          fw_cpl_nreq   <= '0;
        end
      end
    end
  endtask

  // Firmware takes a context from the mailbox and plans its DMA requests
  function automatic void start_fw_job(int ctx);
    int nreq;
    nreq = $urandom_range(3);
    fw_job[ctx]  = 1'b1;
    fw_left[ctx] = nreq;
    fw_nreq[ctx] = nreq;
    for (int r = 0; r < nreq; r++) begin
      fwreq_t q;
      q.ctx    = ctx;
      q.chunk  = $urandom_range(63);
      q.total  = 4096 * (q.chunk + 1);
      q.nbytes = $urandom_range(4096, 1);
      q.addr   = 32'($urandom) & 32'hFFFF_F000;
      q.dir    = 1'($urandom);
      fw_pool.push_back(q);
      fw_pooled[ctx]++;
    end
  endfunction

  // csh_prp offers a firmware-bound dispatch to the mailbox some cycles after
  // it appears and holds it until the mailbox takes it. The mailbox ready
  // follows its room after this cycle's pop, with random backpressure.
  task automatic drive_prp();
    if (prp_mbox_valid && prp_mbox_ready) begin
      prp_mbox_valid <= 1'b0;
    end else if (cmd_disp_valid && cmd_disp_fw && !prp_mbox_valid) begin
      if (!prp_armed) begin
        prp_armed = 1'b1;
        prp_delay = $urandom_range(mbox_delay_max);
      end
      if (prp_delay == 0) prp_mbox_valid <= 1'b1;
      else prp_delay--;
    end
    prp_mbox_ready <= (mbox_q.size() < mbox_depth) && chance(pct_mbox_ready);
  endtask

  // A hardware command whose done is held back until the stray request is taken
  function automatic int stray_target();
    int start;
    start = $urandom_range(NUM_CTX - 1);
    for (int k = 0; k < NUM_CTX; k++) begin
      int ctx;
      ctx = (start + k) % NUM_CTX;
      if (be_job[ctx] && !done_sent[ctx] && !stray_hold[ctx] && trk[ctx].held && !trk[ctx].fw)
        return ctx;
    end
    return -1;
  endfunction

  // ----------------------------------------------------------------------------
  // Abort configuration changes
  // ----------------------------------------------------------------------------
  task automatic change_aborts();
    int live[$];
    phase_count++;
    if (abort_groups) begin
      change_abort_groups();
      return;
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) if (trk[ctx].held && !trk[ctx].complete) live.push_back(ctx);
    for (int s = 0; s < CSH_ABORT_SLOTS; s++) begin
      ab_armed[s] = 1'b0;
      if (chance(70)) begin
        ab_armed[s] = 1'b1;
        if (live.size() > 0 && chance(70)) begin
          int ctx;
          ctx = live[$urandom_range(live.size() - 1)];
          ab_sqid[s] = trk[ctx].sqid;
          ab_cid[s]  = trk[ctx].cid;
          ab_seq[s]  = (trk[ctx].seq + $urandom_range(200, 1)) & 'hFFFF;
        end else begin
          // Aims at entries still to come, some of which are younger than the slot
          ab_sqid[s] = $urandom_range(NUM_QUEUES - 1);
          ab_cid[s]  = (cid_next + $urandom_range(40)) & 'hFFFF;
          ab_seq[s]  = (seq_next + $urandom_range(40)) & 'hFFFF;
        end
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) del_sq[q] = 1'b0;
    if (chance(30)) del_sq[$urandom_range(NUM_QUEUES - 1, 1)] = 1'b1;
    stop = (phase_count % 7 == 6);
  endtask

  // Two or four slots aim at one command, each with its own number in the
  // window. Half the targets are commands whose next operation completes
  // them, the others any command in flight or an entry still to come.
  task automatic change_abort_groups();
    int size;
    int kind;
    int ends[$];
    int live[$];
    size = (phase_count % 2 == 0) ? 2 : 4;
    kind = (phase_count / 2) % 4;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (!trk[ctx].held || trk[ctx].complete) continue;
      live.push_back(ctx);
      if (!trk[ctx].fw && be_job[ctx] && !trk[ctx].done && trk[ctx].rcvd == trk[ctx].chunks &&
          trk[ctx].ret == trk[ctx].rcvd)
        ends.push_back(ctx);
      if (trk[ctx].fw && fw_job[ctx] && fw_nreq[ctx] == 0 && trk[ctx].rcvd == trk[ctx].ret)
        ends.push_back(ctx);
    end
    for (int s = 0; s < CSH_ABORT_SLOTS; s++) ab_armed[s] = 1'b0;
    for (int first = 0; first < CSH_ABORT_SLOTS; first += size) begin
      int pick[$];
      int sqid;
      int cid;
      int seq;
      pick = (kind < 2) ? ends : live;
      if (kind != 3 && pick.size() > 0) begin
        int ctx;
        ctx  = pick[$urandom_range(pick.size() - 1)];
        sqid = trk[ctx].sqid;
        cid  = trk[ctx].cid;
        seq  = trk[ctx].seq;
      end else begin
        int ahead;
        ahead = $urandom_range(12);
        sqid  = $urandom_range(num_sqs);
        cid   = (cid_next + ahead) & 'hFFFF;
        seq   = (seq_next + ahead) & 'hFFFF;
      end
      for (int s = first; s < first + size; s++) begin
        ab_armed[s] = 1'b1;
        ab_sqid[s]  = sqid;
        ab_cid[s]   = cid;
        ab_seq[s]   = (seq + 1 + (s - first) * 50 + $urandom_range(40)) & 'hFFFF;
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) del_sq[q] = 1'b0;
    stop = 1'b0;
  endtask

  // ----------------------------------------------------------------------------
  // Test control
  // ----------------------------------------------------------------------------
  initial begin
    int done_wait;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "cmd_traffic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    num_entries  = 3000;
    pct_bad      = 10;
    pct_fw       = 10;
    pct_flush    = 10;
    pct_big      = 20;
    pct_slot_err = 3;
    pct_ret_err  = 3;
    pct_done_err = 5;
    pct_stray    = 0;
    pct_fetch    = 50;
    pct_ready    = 75;
    abort_phases = 0;
    abort_groups = 1'b0;
    pct_done_abort = 0;
    rate_chunks  = 0;
    pct_go       = 60;
    early_offer  = 1'b0;
    num_sqs      = 0;
    credit_limit   = NUM_CTX;
    mbox_depth     = 16;
    mbox_delay_max = 3;
    pct_mbox_ready = 80;
    pct_mbox_pop   = 50;
    pm_fw_sleep    = 2;
    fw_sleep_min   = 100;
    fw_sleep_max   = 1500;
    case (test_name)
      "cmd_parse": begin
        num_entries = 6000;
        pct_bad     = 60;
        pct_fw      = 5;
        pct_big     = 30;
        pct_fetch   = 90;
        pct_ready   = 90;
      end
      "cmd_firmware": begin
        pct_fw    = 50;
        pct_stray = 5;
      end
      "cmd_abort": begin
        num_entries  = 5000;
        abort_phases = 1;
        pct_fw       = 20;
      end
      // Groups of two and four slots on one command, which is marked, meets
      // the command checks, or completes unmarked with 0007h or another status
      "cmd_abort_groups": begin
        num_entries    = 20000;
        abort_phases   = 1;
        abort_groups   = 1'b1;
        num_sqs        = 2;
        pct_fw         = 30;
        pct_big        = 5;
        pct_slot_err   = 1;
        pct_ret_err    = 1;
        pct_done_abort = 50;
      end
      "cmd_small": begin
        num_entries = 3000;
        pct_fw      = 20;
        pct_stray   = 5;
        pct_fetch   = 90;
        pct_ready   = 60;
        abort_phases = 1;
      end
      "cmd_rate_4k", "cmd_rate_128k": begin
        num_entries = (test_name == "cmd_rate_4k") ? 2000 : 200;
        rate_chunks = (test_name == "cmd_rate_4k") ? 1 : 32;
        pct_bad      = 0;
        pct_slot_err = 0;
        pct_ret_err  = 0;
        pct_done_err = 0;
        pct_fetch    = 100;
        pct_ready    = 100;
        pct_go       = 100;
      end
      "cmd_reset": begin
        num_entries  = 2000;
        pct_fw       = 20;
        pct_stray    = 5;
        early_offer  = 1'b1;
      end
      // Two I/O SQs and the admin SQ, with slow completion acceptance, so
      // records wait while later entries of their own SQ are accepted
      "cmd_stamp": begin
        num_entries = 4000;
        num_sqs     = 2;
        pct_bad     = 40;
        pct_fw      = 40;
        pct_fetch   = 90;
        pct_ready   = 30;
      end
      "cmd_traffic": begin
        pct_big   = 50;
        pct_ready = 60;
      end
      // Firmware-bound entries wait for a full two-entry mailbox while
      // firmware sleeps and hardware commands complete around them, so for
      // long stretches the waiting entries are the only contexts held by the
      // hardware path, and cmd_hw_idle must stay low until each is taken
      "cmd_mbox_hold": begin
        num_entries    = 4000;
        credit_limit   = 24;
        pct_fw         = 35;
        pct_bad        = 5;
        pct_big        = 10;
        pct_fetch      = 70;
        pct_ready      = 80;
        pct_go         = 80;
        mbox_depth     = 2;
        mbox_delay_max = 6;
        pct_mbox_ready = 60;
        pct_mbox_pop   = 30;
        pm_fw_sleep    = 12;
        fw_sleep_min   = 150;
        fw_sleep_max   = 1200;
      end
      default: begin
        $display("FAIL %s: unknown test name", test_name);
        $finish;
      end
    endcase

    // Namespaces: 512 B, 4 KiB, inactive, and a 4 KiB one that ends at the top
    ns_active = '{1'b1, 1'b1, 1'b0, 1'b1};
    ns_4k     = '{1'b0, 1'b1, 1'b1, 1'b1};
    ns_size   = '{64'd2000000, 64'h0000_0100_0000_0000, 64'd4096, 64'hFFFF_FFFF_FFFF_FFFF};
    // A falling edge is needed for the asynchronous reset to act
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Fetch may offer an entry in the first cycle after reset, and the DUT
    // must hold it until the free list fill ends
    wait (cmd_init_done === 1'b1);
    @(posedge clk);

    // Reset in mid-traffic, then a full run from scratch
    if (test_name == "cmd_reset") begin
      wait (issued >= num_entries / 2);
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      if (cmd_init_done !== 1'b0) fail("init done still high after reset");
      wait (cmd_init_done === 1'b1);
    end

    done_wait = 0;
    while (cycle < MAX_CYCLES) begin
      @(posedge clk);
      if (completed == num_entries && free_pool.size() == 0) begin
        done_wait++;
        if (done_wait == 20) break;
      end
      if (cycle - last_progress > STALL_LIMIT) begin
        fail($sformatf("no progress for %0d cycles: %0d of %0d completed", STALL_LIMIT, completed,
                       num_entries));
        break;
      end
    end

    // End state
    if (completed != num_entries) fail($sformatf("%0d of %0d entries completed", completed, num_entries));
    if (exp_chunk.size() != 0) fail($sformatf("%0d chunks never came", exp_chunk.size()));
    if (exp_bechunk.size() != 0) fail($sformatf("%0d back-end chunks never came", exp_bechunk.size()));
    if (exp_dmaret.size() != 0) fail($sformatf("%0d firmware returns never came", exp_dmaret.size()));
    if (exp_stray.size() != 0) fail($sformatf("%0d stray reports never came", exp_stray.size()));
    foreach (exp_report[key]) if (exp_report[key] != 0) fail($sformatf("abort report %0d missing", key));
    if (cmd_idle !== 1'b1 || cmd_hw_idle !== 1'b1) fail("not idle at the end");
    if (credits != credit_limit) fail($sformatf("%0d credits back of %0d", credits, credit_limit));

    $display("%s: %0d entries, %0d dispatched (%0d firmware), %0d failed at parse, %0d slots, %0d returns",
             test_name, issued, count_disp, count_fw, count_fail, count_slot, count_ret);
    $display("%s: slot and seq checked on %0d parser, %0d hardware and %0d firmware records",
             test_name, count_rec_fail, count_rec_hw, count_rec_fw);
    $display("%s: stamp checked on %0d records, past its own slot on %0d parser and %0d firmware records, %0d parser records beside an entry of their SQ",
             test_name, count_stamp, count_stamp_fail_later, count_stamp_fw_later,
             count_stamp_fail_beside);
    if (test_name == "cmd_stamp" &&
        (count_stamp_fail_later == 0 || count_stamp_fw_later == 0 || count_stamp_fail_beside == 0))
      fail("stamp cases not reached");
    $display("%s: %0d aborted and %0d normal abort reports, %0d stray reports, %0d cycles", test_name,
             count_abort, count_normal, count_stray, cycle);
    $display("%s: %0d completions reported to slots armed after another mark", test_name, count_late_slot);
    $display("%s: %0d dones before their last slot, %0d returns out of chunk order", test_name,
             count_early_done, count_reorder);
    $display("%s: %0d stamps loaded beside an acceptance of their SQ, %0d beside its registered row write",
             test_name, count_stamp_load_accept, count_stamp_load_write);
    $display("%s: cmd_hw_idle checked in %0d cycles, %0d mailbox handshakes, %0d after waiting, %0d cycles waiting at a full mailbox",
             test_name, count_hw_idle_checks, count_mbox_take, count_mbox_waited, count_mbox_full);
    $display("%s: %0d cycles in %0d stretches with only waiting firmware-bound entries held by the hardware path",
             test_name, count_wait_alone, count_wait_alone_runs);
    for (int size = 2; size <= CSH_ABORT_SLOTS; size++) begin
      if (group_reports[size][REPORT_CHECK] + group_reports[size][REPORT_MARK] +
          group_reports[size][REPORT_CPL_ABORT] + group_reports[size][REPORT_CPL_OTHER] > 0)
        $display("%s: reports naming %0d slots: %0d at the command checks, %0d marks, %0d unmarked completions with 0007h, %0d with another status",
                 test_name, size, group_reports[size][REPORT_CHECK], group_reports[size][REPORT_MARK],
                 group_reports[size][REPORT_CPL_ABORT], group_reports[size][REPORT_CPL_OTHER]);
    end
    if (abort_groups) begin
      for (int size = 2; size <= CSH_ABORT_SLOTS; size += 2) begin
        if (group_reports[size][REPORT_CHECK] == 0 || group_reports[size][REPORT_MARK] == 0 ||
            group_reports[size][REPORT_CPL_ABORT] == 0 || group_reports[size][REPORT_CPL_OTHER] == 0)
          fail($sformatf("reports naming %0d slots not reached in every kind", size));
      end
    end
    if (test_name == "cmd_stamp" && (count_stamp_load_accept == 0 || count_stamp_load_write == 0))
      fail("stamp loads beside an acceptance or a registered row write not reached");
    if (test_name == "cmd_mbox_hold" &&
        (count_mbox_full < 5000 || count_wait_alone < 5000 || count_wait_alone_runs < 20))
      fail("too few cycles with entries waiting alone at a full mailbox");
    if (rate_chunks > 0) begin
      real per_cmd;
      real port_per_cmd;
      real port_share;
      per_cmd      = real'(last_cpl - first_accept) / real'(num_entries);
      port_per_cmd = real'(port_busy) / real'(num_entries);
      // Port share at the target rates: one 4 KiB command per 160 cycles, and
      // 128 KiB at 22 bytes per cycle
      port_share = port_per_cmd / ((rate_chunks == 1) ? 160.0 : (131072.0 / 22.0));
      $display("%s: %0.1f cycles per command, %0.1f context table cycles per command, %0.1f%% of the port at the target rate",
               test_name, per_cmd, port_per_cmd, 100.0 * port_share);
      if (rate_chunks == 1 && per_cmd > 160.0) fail("4 KiB commands slower than one per 160 cycles");
      if (rate_chunks == 1 && port_per_cmd > 40.0) fail("more than 40 context table cycles per command");
      if (port_share > 0.25) fail("context table port above a quarter busy at the target rate");
      if (rate_chunks > 1 && per_cmd > 131072.0 / 22.0) fail("128 KiB commands slower than 22 bytes per cycle");
    end
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
