// ============================================================================
// csh_corner_tests.sv
// Corner-case top-level test sequences
// ============================================================================

`timescale 1ns / 1ps

module csh_corner_tests;
  import csh_tb_pkg::*;

  `include "dv/tb/csh_tb_steps.svh"

  // --------------------------------------------------------------------------
  // Firmware registers used directly
  // --------------------------------------------------------------------------
  localparam bit [11:0] FW_EVT_STATUS  = 12'h010;
  localparam bit [11:0] FW_SHN_ACK     = 12'h018;
  localparam bit [11:0] FW_ERR_INFO    = 12'h040;
  localparam bit [11:0] FW_ERR_ADDR_LO = 12'h044;
  localparam bit [11:0] FW_ERR_ADDR_HI = 12'h048;
  localparam bit [11:0] FW_QOP_CTRL    = 12'h074;
  localparam bit [11:0] FW_QOP_STATUS  = 12'h078;
  localparam bit [11:0] FW_MBOX_COUNT  = 12'h200;
  localparam bit [11:0] FW_FWCPL_CTX   = 12'h300;
  localparam bit [11:0] FW_FWCPL_STAT  = 12'h304;
  localparam bit [11:0] FW_FWCPL_DW0   = 12'h308;
  localparam bit [11:0] FW_FWCPL_DW1   = 12'h30C;
  localparam bit [11:0] FW_FWCPL_NDMA  = 12'h310;
  localparam bit [11:0] FW_FWCPL_CTRL  = 12'h314;
  localparam bit [11:0] FW_ABT_STATE0  = 12'h40C;

  localparam int        EVT_DB_ERR     = 3;
  localparam int        EVT_XFER_ERR   = 4;
  localparam int        EVT_FWCPL_DROP = 5;
  localparam int        EVT_FATAL      = 11;

  localparam bit [2:0]  QOP_DELETE_SQ  = 3'd2;
  localparam bit [2:0]  ABT_ARMED      = 3'd1;

  localparam longint unsigned WRITE_REGION = 64'h2_0000;

  // --------------------------------------------------------------------------
  // Port monitor
  // --------------------------------------------------------------------------
  typedef struct {
    int unsigned     ctx;
    int unsigned     chunk;
    bit              err;
    int unsigned     sqid;
    bit [7:0]        opcode;
    longint unsigned at;
  } chunk_event_t;

  typedef struct {
    bit [1:0]        kind;
    int unsigned     sqid;
    int unsigned     cid;
    bit [15:0]       seq;
    longint unsigned at;
  } abort_event_t;

  int unsigned     host_reads_open[32];
  int unsigned     host_writes_open;
  int unsigned     buf_reads_open;
  int unsigned     buf_writes_open;
  int unsigned     be_cmds_open;
  int unsigned     be_slots_open;
  int unsigned     ctx_sqid[256];
  bit [7:0]        ctx_opcode[256];
  int unsigned     be_cmds_per_sq[NUM_QUEUES];
  chunk_event_t    chunk_events[$];
  abort_event_t    abort_events[$];
  longint unsigned page_last_access[longint unsigned];
  longint unsigned msix_writes[longint unsigned];
  longint unsigned msix_last_write[longint unsigned];
  longint unsigned qop_go_cycle;
  bit [2:0]        qop_go_op;
  longint unsigned qop_idle_cycle;
  int unsigned     qop_go_host_reads;
  longint unsigned shn_ack_cycle;
  bit              host_quiet;
  bit              host_quiet_reported;
  longint unsigned cq_quiet_from;
  int unsigned     stale_responses;
  longint unsigned sq_entries_fetched;
  longint unsigned qop_go_fetched;
  longint unsigned slot_page[int unsigned];
  longint unsigned buf_last_aw[longint unsigned];

  function automatic int unsigned host_reads_total();
    int unsigned total;
    total = 0;
    foreach (host_reads_open[i]) total += host_reads_open[i];
    return total;
  endfunction

  function automatic bit ports_idle();
    return host_reads_total() == 0 && host_writes_open == 0 && buf_reads_open == 0 &&
           buf_writes_open == 0 && be_cmds_open == 0 && be_slots_open == 0;
  endfunction

  function automatic string port_state();
    return $sformatf("host reads %0d, host writes %0d, buffer reads %0d, buffer writes %0d, back-end commands %0d, slots %0d",
                     host_reads_total(), host_writes_open, buf_reads_open, buf_writes_open,
                     be_cmds_open, be_slots_open);
  endfunction

  // A test that injects a stale response on purpose counts it without an error
  bit              stale_expected;

  function automatic void stale(string what);
    stale_responses++;
    if (stale_expected) tb_info($sformatf("%s with no request outstanding, injected", what));
    else tb_error($sformatf("%s with no request outstanding", what));
  endfunction

  function automatic bit msix_range(longint unsigned addr);
    return addr >= HOST_MSIX_BASE && addr < HOST_MSIX_BASE + HOST_MSIX_SPAN;
  endfunction

  always @(posedge csh_tb_top.clk) begin
    if (!csh_tb_top.rst_n) begin
      foreach (host_reads_open[i]) host_reads_open[i] = 0;
      host_writes_open = 0;
      buf_reads_open = 0;
      buf_writes_open = 0;
      be_cmds_open = 0;
      be_slots_open = 0;
      sq_entries_fetched = 0;
    end else begin

      // Responses before requests, so a request of the same cycle is not matched
      if (csh_tb_top.m_axi_host_rvalid && csh_tb_top.m_axi_host_rready) begin
        if (host_reads_open[csh_tb_top.m_axi_host_rid] == 0)
          stale($sformatf("host R beat on ID %0d", csh_tb_top.m_axi_host_rid));
        else if (csh_tb_top.m_axi_host_rlast)
          host_reads_open[csh_tb_top.m_axi_host_rid]--;
      end
      if (csh_tb_top.m_axi_host_bvalid && csh_tb_top.m_axi_host_bready) begin
        if (host_writes_open == 0) stale("host B response");
        else host_writes_open--;
      end
      if (csh_tb_top.m_axi_buf_rvalid && csh_tb_top.m_axi_buf_rready) begin
        if (buf_reads_open == 0) stale("buffer R beat");
        else if (csh_tb_top.m_axi_buf_rlast) buf_reads_open--;
      end
      if (csh_tb_top.m_axi_buf_bvalid && csh_tb_top.m_axi_buf_bready) begin
        if (buf_writes_open == 0) stale("buffer B response");
        else buf_writes_open--;
      end
      if (csh_tb_top.be_done_valid && csh_tb_top.be_done_ready) begin
        if (be_cmds_open == 0) stale($sformatf("be_done for ctx %0d", csh_tb_top.be_done_ctx));
        else be_cmds_open--;
      end
      if (csh_tb_top.be_chunk_valid && csh_tb_top.be_chunk_ready) begin
        chunk_event_t event_record;
        event_record.ctx = csh_tb_top.be_chunk_ctx;
        event_record.chunk = csh_tb_top.be_chunk_chunk;
        event_record.err = csh_tb_top.be_chunk_err;
        event_record.sqid = ctx_sqid[csh_tb_top.be_chunk_ctx];
        event_record.opcode = ctx_opcode[csh_tb_top.be_chunk_ctx];
        event_record.at = cycle;
        chunk_events.push_back(event_record);
        if (be_slots_open != 0) be_slots_open--;
      end
      if (csh_tb_top.be_slot_valid && csh_tb_top.be_slot_ready) begin
        be_slots_open++;
        slot_page[{csh_tb_top.be_slot_ctx, 2'b00, csh_tb_top.be_slot_chunk}] = csh_tb_top.be_slot_addr >> 12;
      end

      // Requests
      if (csh_tb_top.m_axi_host_arvalid && csh_tb_top.m_axi_host_arready) begin
        host_reads_open[csh_tb_top.m_axi_host_arid]++;
        page_last_access[csh_tb_top.m_axi_host_araddr >> 12] = cycle;
        if (csh_tb_top.u_ref.find_sq(csh_tb_top.m_axi_host_araddr) >= 0)
          sq_entries_fetched += (64'(csh_tb_top.m_axi_host_arlen) + 1) / 2;
      end
      if (csh_tb_top.m_axi_host_awvalid && csh_tb_top.m_axi_host_awready) begin
        longint unsigned addr;
        addr = csh_tb_top.m_axi_host_awaddr;
        host_writes_open++;
        page_last_access[addr >> 12] = cycle;
        if (msix_range(addr)) begin
          if (!msix_writes.exists(addr)) msix_writes[addr] = 0;
          msix_writes[addr]++;
          msix_last_write[addr] = cycle;
        end
        if (cq_quiet_from != 0 && cycle > cq_quiet_from &&
            (msix_range(addr) || csh_tb_top.u_ref.find_cq(addr) >= 0))
          tb_error($sformatf("host write at %h (CQ entry or MSI-X message) after the controller stopped posting at cycle %0d",
                             addr, cq_quiet_from));
      end
      if (host_quiet && !host_quiet_reported &&
          (csh_tb_top.m_axi_host_awvalid || csh_tb_top.m_axi_host_arvalid)) begin
        host_quiet_reported = 1'b1;
        tb_error($sformatf("host access at %h after CSTS.RDY read 0",
                           csh_tb_top.m_axi_host_awvalid ? csh_tb_top.m_axi_host_awaddr :
                                                           csh_tb_top.m_axi_host_araddr));
      end
      if (csh_tb_top.m_axi_buf_arvalid && csh_tb_top.m_axi_buf_arready) buf_reads_open++;
      if (csh_tb_top.m_axi_buf_awvalid && csh_tb_top.m_axi_buf_awready) begin
        buf_writes_open++;
        buf_last_aw[csh_tb_top.m_axi_buf_awaddr >> 12] = cycle;
      end
      if (csh_tb_top.be_cmd_valid && csh_tb_top.be_cmd_ready) begin
        be_cmds_open++;
        ctx_sqid[csh_tb_top.be_cmd_ctx] = csh_tb_top.be_cmd_sqid;
        ctx_opcode[csh_tb_top.be_cmd_ctx] = csh_tb_top.be_cmd_opcode;
        be_cmds_per_sq[csh_tb_top.be_cmd_sqid]++;
      end
      if (csh_tb_top.be_abort_valid && csh_tb_top.be_abort_ready) begin
        abort_event_t abort_record;
        abort_record.kind = csh_tb_top.be_abort_kind;
        abort_record.sqid = csh_tb_top.be_abort_sqid;
        abort_record.cid = csh_tb_top.be_abort_cid;
        abort_record.seq = csh_tb_top.be_abort_seq;
        abort_record.at = cycle;
        abort_events.push_back(abort_record);
      end

      // Firmware accesses that the tests time against
      if (csh_tb_top.apb_psel && csh_tb_top.apb_penable && csh_tb_top.apb_pready) begin
        if (csh_tb_top.apb_pwrite && csh_tb_top.apb_paddr == FW_QOP_CTRL && csh_tb_top.apb_pwdata[31]) begin
          qop_go_cycle = cycle;
          qop_go_op = csh_tb_top.apb_pwdata[2:0];
          qop_idle_cycle = 0;
          qop_go_host_reads = host_reads_total();
          qop_go_fetched = sq_entries_fetched;
        end
        if (!csh_tb_top.apb_pwrite && csh_tb_top.apb_paddr == FW_QOP_STATUS && !csh_tb_top.apb_prdata[0] &&
            qop_go_cycle != 0 && qop_idle_cycle == 0)
          qop_idle_cycle = cycle;
        if (csh_tb_top.apb_pwrite && csh_tb_top.apb_paddr == FW_SHN_ACK && csh_tb_top.apb_pwdata[0])
          shn_ack_cycle = cycle;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Request server
  // --------------------------------------------------------------------------
  // Every task is inlined into its caller at build time, so each call of a large
  // driver task would be a full copy in one generated function. The tests
  // post requests instead, and one forked body per kind makes the call.
  typedef enum int {
    REQ_SUBMIT_IO,
    REQ_MAKE_PAIR,
    REQ_CREATE_CQ,
    REQ_CREATE_SQ,
    REQ_DELETE_SQ,
    REQ_ADMIN,
    REQ_BRING_UP,
    REQ_ENABLE,
    REQ_RESTART
  } request_kind_t;

  typedef struct {
    request_kind_t   kind;
    int unsigned     ticket;
    int unsigned     qid;
    bit [7:0]        opcode;
    int unsigned     nsid;
    longint unsigned slba;
    int unsigned     nlb;
    int              prp1_offset;
    int              list_offset;
    int unsigned     size;
    int unsigned     target;
    bit              ien;
    int unsigned     prio;
    sqe_t            sqe;
  } request_t;

  typedef struct {
    int unsigned uid;
    bit [14:0]   status;
    bit [31:0]   dw0;
  } reply_t;

  request_t    requests[$];
  reply_t      replies[int unsigned];
  int unsigned next_ticket;

  task automatic serve_request(input request_t request);
    reply_t reply;
    reply.uid = 0;
    reply.status = ST_SUCCESS;
    reply.dw0 = 32'h0;
    case (request.kind)
      REQ_SUBMIT_IO:
        csh_tb_top.u_drv.submit_io(request.qid, request.opcode, request.nsid, request.slba, request.nlb,
                                   request.prp1_offset, request.list_offset, reply.uid);
      REQ_MAKE_PAIR: csh_tb_top.u_drv.make_pair(request.qid, request.size, request.prio);
      REQ_CREATE_CQ: csh_tb_top.u_drv.create_cq(request.qid, request.size, request.target, request.ien, reply.status);
      REQ_CREATE_SQ: csh_tb_top.u_drv.create_sq(request.qid, request.size, request.target, request.prio, reply.status);
      REQ_DELETE_SQ: csh_tb_top.u_drv.delete_sq(request.qid, reply.status);
      REQ_ADMIN:     csh_tb_top.u_drv.admin(request.sqe, reply.status, reply.dw0);
      REQ_BRING_UP:  bring_up(request.size);
      REQ_ENABLE:    csh_tb_top.u_drv.enable(request.size, 3'b000);
      REQ_RESTART:   restart(request.size);
      default:       tb_error("request server: unknown request");
    endcase
    replies[request.ticket] = reply;
  endtask

  initial begin
    forever begin
      while (requests.size() != 0) begin
        fork
          automatic request_t request = requests.pop_front();
          serve_request(request);
        join_none
      end
      #0.5;
    end
  end

  task automatic call_server(input request_t request, output reply_t reply);
    int unsigned ticket;
    next_ticket++;
    ticket = next_ticket;
    request.ticket = ticket;
    requests.push_back(request);
    while (!replies.exists(ticket)) #0.5;
    reply = replies[ticket];
    replies.delete(ticket);
  endtask

  function automatic request_t blank_request(request_kind_t kind);
    request_t request;
    request.kind = kind;
    request.qid = 0;
    request.opcode = 8'h0;
    request.nsid = 0;
    request.slba = 0;
    request.nlb = 0;
    request.prp1_offset = 0;
    request.list_offset = 0;
    request.size = 0;
    request.target = 0;
    request.ien = 1'b0;
    request.prio = 0;
    foreach (request.sqe[i]) request.sqe[i] = 32'h0;
    return request;
  endfunction

  task automatic submit(input int unsigned qid, input bit [7:0] opcode, input int unsigned nsid,
                        input longint unsigned slba, input int unsigned nlb, input int prp1_offset,
                        input int list_offset, output int unsigned uid);
    request_t request;
    reply_t reply;
    request = blank_request(REQ_SUBMIT_IO);
    request.qid = qid;
    request.opcode = opcode;
    request.nsid = nsid;
    request.slba = slba;
    request.nlb = nlb;
    request.prp1_offset = prp1_offset;
    request.list_offset = list_offset;
    call_server(request, reply);
    uid = reply.uid;
  endtask

  task automatic make_pair(input int unsigned qid, input int unsigned size, input int unsigned prio);
    request_t request;
    reply_t reply;
    request = blank_request(REQ_MAKE_PAIR);
    request.qid = qid;
    request.size = size;
    request.prio = prio;
    call_server(request, reply);
  endtask

  task automatic create_cq(input int unsigned qid, input int unsigned size, input int unsigned vector,
                           input bit ien, output bit [14:0] status);
    request_t request;
    reply_t reply;
    request = blank_request(REQ_CREATE_CQ);
    request.qid = qid;
    request.size = size;
    request.target = vector;
    request.ien = ien;
    call_server(request, reply);
    status = reply.status;
  endtask

  task automatic create_sq(input int unsigned qid, input int unsigned size, input int unsigned cqid,
                           input int unsigned prio, output bit [14:0] status);
    request_t request;
    reply_t reply;
    request = blank_request(REQ_CREATE_SQ);
    request.qid = qid;
    request.size = size;
    request.target = cqid;
    request.prio = prio;
    call_server(request, reply);
    status = reply.status;
  endtask

  task automatic delete_sq(input int unsigned qid, output bit [14:0] status);
    request_t request;
    reply_t reply;
    request = blank_request(REQ_DELETE_SQ);
    request.qid = qid;
    call_server(request, reply);
    status = reply.status;
  endtask

  task automatic admin(input sqe_t sqe, output bit [14:0] status, output bit [31:0] dw0);
    request_t request;
    reply_t reply;
    request = blank_request(REQ_ADMIN);
    request.sqe = sqe;
    call_server(request, reply);
    status = reply.status;
    dw0 = reply.dw0;
  endtask

  task automatic setup_request(input request_kind_t kind, input int unsigned admin_size);
    request_t request;
    reply_t reply;
    request = blank_request(kind);
    request.size = admin_size;
    call_server(request, reply);
  endtask

  // --------------------------------------------------------------------------
  // Common steps
  // --------------------------------------------------------------------------
  bit              corner_traffic_stop;
  longint unsigned corner_write_lba;

  // Reads anywhere below the write region, Writes each to fresh LBAs of namespace 2
  task automatic corner_traffic(input int unsigned qid, input int unsigned count, input int unsigned depth,
                                input int unsigned write_pct, input int unsigned max_nlb);
    traffic_running++;
    for (int unsigned n = 0; n < count; n++) begin
      int unsigned uid;
      int unsigned nlb;
      longint unsigned slba;
      bit [7:0] opcode;
      while ((csh_tb_top.u_drv.live_per_sq[qid] >= depth || csh_tb_top.u_drv.sq_free(qid) == 0) &&
             !corner_traffic_stop)
        @(posedge csh_tb_top.clk);
      if (corner_traffic_stop) break;
      nlb = $urandom % (max_nlb + 1);
      opcode = ($urandom % 100 < write_pct) ? OPC_WRITE : OPC_READ;
      if (opcode == OPC_WRITE) begin
        slba = WRITE_REGION + corner_write_lba % 64'h1_FF00;
        corner_write_lba += 64;
      end else begin
        slba = $urandom % (WRITE_REGION - 64);
      end
      submit(qid, opcode, 2, slba, nlb, -1, -1, uid);
      csh_tb_top.u_drv.ring(qid);
      wait_cycles($urandom % 20);
    end
    traffic_running--;
  endtask

  task automatic stop_traffic();
    corner_traffic_stop = 1'b1;
    while (traffic_running != 0) @(posedge csh_tb_top.clk);
    corner_traffic_stop = 1'b0;
  endtask

  task automatic io_and_wait(input int unsigned qid, input bit [7:0] opcode, input int unsigned nsid,
                             input longint unsigned slba, input int unsigned nlb, input int prp1_offset,
                             input int list_offset, input string what);
    int unsigned uid;
    submit(qid, opcode, nsid, slba, nlb, prp1_offset, list_offset, uid);
    ring_and_check(qid, uid, 200000, ST_SUCCESS, what);
  endtask

  task automatic wait_be_seen(input int unsigned uid, input int unsigned limit, input string what);
    longint unsigned start;
    start = cycle;
    while (!csh_tb_top.u_ref.commands[uid].be_seen && cycle - start < limit) @(posedge csh_tb_top.clk);
    if (!csh_tb_top.u_ref.commands[uid].be_seen)
      tb_error($sformatf("%s: command never reached the back end within %0d cycles", what, limit));
  endtask

  // A command freed without a CQ entry leaves the host and model books, and
  // its pages stay allocated so that a late stray write hits no command
  function automatic void forget_command(int unsigned uid);
    csh_ref_model ref_model;
    int unsigned key;
    int unsigned sqid;
    ref_model = csh_tb_top.u_ref;
    sqid = ref_model.commands[uid].sqid;
    key = ref_model.key_of(sqid, ref_model.commands[uid].cid);
    ref_model.commands[uid].implicit_ok = 1'b1;
    if (ref_model.live.exists(key) && ref_model.live[key] == uid) ref_model.live.delete(key);
    ref_model.release_pages(uid);
    if (csh_tb_top.u_drv.live_uid.exists(key) && csh_tb_top.u_drv.live_uid[key] == uid) begin
      csh_tb_top.u_drv.live_uid.delete(key);
      csh_tb_top.u_drv.live_per_sq[sqid]--;
    end
    csh_tb_top.u_drv.cmd_pages.delete(uid);
  endfunction

  function automatic void forget_open(int sqid);
    csh_ref_model ref_model;
    int unsigned uids[$];
    ref_model = csh_tb_top.u_ref;
    foreach (ref_model.commands[uid]) begin
      if (!ref_model.commands[uid].completed && (sqid < 0 || ref_model.commands[uid].sqid == sqid))
        uids.push_back(uid);
    end
    foreach (uids[i]) forget_command(uids[i]);
  endfunction

  // Host pages of commands that are still open on an SQ
  function automatic void open_pages(int unsigned sqid, output longint unsigned pages[$]);
    csh_ref_model ref_model;
    ref_model = csh_tb_top.u_ref;
    pages.delete();
    foreach (ref_model.commands[uid]) begin
      if (!ref_model.commands[uid].completed && ref_model.commands[uid].sqid == sqid) begin
        longint unsigned owned[$];
        owned = ref_model.commands[uid].pages;
        foreach (owned[i]) pages.push_back(owned[i]);
      end
    end
  endfunction

  // Queues are gone after a disable; every open command was freed without an entry
  function automatic void forget_queues();
    forget_open(-1);
    csh_tb_top.u_drv.live_uid.delete();
    foreach (csh_tb_top.u_drv.live_per_sq[i]) csh_tb_top.u_drv.live_per_sq[i] = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      csh_tb_top.u_ref.remove_sq(q);
      csh_tb_top.u_ref.remove_cq(q);
      csh_tb_top.u_drv.sqs[q].valid = 1'b0;
      csh_tb_top.u_drv.cqs[q].valid = 1'b0;
    end
  endfunction

  task automatic wait_fetched(input int unsigned limit);
    longint unsigned start;
    bit all;
    start = cycle;
    do begin
      all = 1'b1;
      for (int q = 0; q < NUM_QUEUES; q++)
        if (csh_tb_top.u_ref.sqs[q].valid && csh_tb_top.u_ref.sqs[q].fetch != csh_tb_top.u_ref.sqs[q].tail)
          all = 1'b0;
      if (!all) @(posedge csh_tb_top.clk);
    end while (!all && cycle - start < limit);
    if (!all) tb_error($sformatf("submitted entries not fetched within %0d cycles", limit));
  endtask

  // Clears CC.EN and polls CSTS back to back, so the drain is checked in the
  // cycles right after CSTS.RDY fell
  task automatic clear_enable(input string what, output bit [31:0] csts);
    bit [31:0] cc;
    bit ok;
    longint unsigned start;
    csh_tb_top.u_axil.read(BAR_CC, cc);
    csh_tb_top.u_axil.write(BAR_CC, cc & ~32'h1);
    ok = 1'b0;
    start = cycle;
    while (!ok && cycle - start < 400000) begin
      csh_tb_top.u_axil.read(BAR_CSTS, csts);
      if (!csts[0]) ok = 1'b1;
    end
    if (!ok) begin
      tb_error($sformatf("%s: CSTS.RDY still 1 %0d cycles after CC.EN was cleared (%s)", what,
                         cycle - start, port_state()));
      return;
    end
    if (!ports_idle())
      tb_error($sformatf("%s: CSTS.RDY read 0 with transfers open (%s)", what, port_state()));
    host_quiet = 1'b1;
    host_quiet_reported = 1'b0;
    tb_info($sformatf("%s: CSTS.RDY fell %0d cycles after CC.EN was cleared, CSTS %h", what, cycle - start, csts));
  endtask

  task automatic reenable(input int unsigned admin_size);
    host_quiet = 1'b0;
    cq_quiet_from = 0;
    setup_request(REQ_ENABLE, admin_size);
  endtask

  task automatic restart_firmware();
    csh_tb_top.u_fw.halted = 1'b0;
    fork
      csh_tb_top.u_fw.run();
    join_none
  endtask

  task automatic wait_event(input int bit_index, input longint unsigned count_before, input int unsigned limit,
                            input string what);
    longint unsigned start;
    start = cycle;
    while (csh_tb_top.u_fw.events_seen[bit_index] == count_before && cycle - start < limit) @(posedge csh_tb_top.clk);
    if (csh_tb_top.u_fw.events_seen[bit_index] == count_before)
      tb_error($sformatf("%s: event bit %0d not raised within %0d cycles", what, bit_index, limit));
  endtask

  // CQ 1 on vector 1, for SQs that the test creates
  task automatic start_shared_cq(input int unsigned size);
    bit [14:0] status;
    setup_request(REQ_BRING_UP, 16);
    csh_tb_top.u_drv.program_vector(1, 1'b0);
    create_cq(1, size, 1, 1'b1, status);
  endtask

  // --------------------------------------------------------------------------
  // write_basic
  // --------------------------------------------------------------------------
  task automatic test_write_basic();
    longint unsigned flash_before;
    longint unsigned expected_bytes;
    int unsigned uids[$];

    setup_request(REQ_BRING_UP, 16);
    make_pair(1, 64, 0);
    csh_tb_top.u_host_mem.read_latency = 80;
    csh_tb_top.u_host_mem.read_jitter = 40;
    csh_tb_top.u_be.latency = 60;
    stats_begin();
    flash_before = csh_tb_top.u_ref.flash_bytes_checked;

    // One at a time: 4 KiB at a page, 4 KiB of 512 B LBAs, 4 KiB at a dword
    // offset over PRP2, 8 KiB over PRP2, 128 KiB over a list, 128 KiB at a
    // dword offset with the list inside its page
    io_and_wait(1, OPC_WRITE, 2, 64'h100, 0, 0, 0, "4 KiB write at a page");
    io_and_wait(1, OPC_WRITE, 1, 64'h2000, 7, 0, 0, "4 KiB write of 512 B LBAs");
    io_and_wait(1, OPC_WRITE, 2, 64'h101, 0, 12'h204, 0, "4 KiB write at dword offset 204h");
    io_and_wait(1, OPC_WRITE, 2, 64'h102, 1, 0, 0, "8 KiB write over PRP2");
    io_and_wait(1, OPC_WRITE, 2, 64'h200, 31, 0, 0, "128 KiB write over a PRP list");
    io_and_wait(1, OPC_WRITE, 2, 64'h300, 31, 12'hFFC, 12'h40, "128 KiB write at dword offset FFCh");
    io_and_wait(1, OPC_WRITE, 1, 64'h4000, 255, 12'h10, 0, "128 KiB write of 512 B LBAs at offset 10h");
    expected_bytes = 3 * 4096 + 8192 + 3 * 131072;

    // Then overlapping in time
    for (int n = 0; n < 12; n++) begin
      int unsigned uid;
      submit(1, OPC_WRITE, 2, 64'h1000 + 64'(n) * 32, (n % 2) ? 31 : 3,
                                 (n % 3 == 0) ? 4 * (n + 1) : 0, 8 * n, uid);
      uids.push_back(uid);
      expected_bytes += ((n % 2) ? 32 : 4) * 4096;
    end
    csh_tb_top.u_drv.ring(1);
    foreach (uids[i]) wait_status(uids[i], 200000, ST_SUCCESS, $sformatf("overlapping write %0d", i));
    if (csh_tb_top.u_ref.flash_bytes_checked - flash_before != expected_bytes)
      tb_error($sformatf("write_basic: %0d flash bytes checked, expected %0d",
                         csh_tb_top.u_ref.flash_bytes_checked - flash_before, expected_bytes));

    // Read back through the Read path, checked against the written image
    io_and_wait(1, OPC_READ, 2, 64'h100, 2, 0, 0, "read back 100h");
    io_and_wait(1, OPC_READ, 1, 64'h2000, 7, 0, 0, "read back ns 1");
    io_and_wait(1, OPC_READ, 2, 64'h200, 31, 12'h80, 0, "read back 200h");
    io_and_wait(1, OPC_READ, 2, 64'h300, 31, 0, 0, "read back 300h");
    io_and_wait(1, OPC_READ, 1, 64'h4000, 255, 0, 0, "read back ns 1 at 4000h");
    io_and_wait(1, OPC_READ, 2, 64'h1000, 63, 0, 0, "read back 1000h");
    io_and_wait(1, OPC_READ, 2, 64'h1040, 63, 0, 0, "read back 1040h");
    io_and_wait(1, OPC_READ, 2, 64'h1080, 63, 0, 0, "read back 1080h");
    io_and_wait(1, OPC_READ, 2, 64'h10C0, 63, 0, 0, "read back 10C0h");
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // prp_chain_across_page
  // --------------------------------------------------------------------------
  // Checks that the host layout chains where the case needs it
  task automatic chain_case(input bit [7:0] opcode, input longint unsigned slba, input int unsigned nlb,
                            input int unsigned prp1_offset, input int unsigned list_offset,
                            input bit chains, input string what);
    int unsigned pages;
    int unsigned length;
    length = (nlb + 1) * 4096;
    pages = 1 + (length - (length < 4096 - prp1_offset ? length : 4096 - prp1_offset) + 4095) / 4096;
    if ((list_offset + 8 * (pages - 1) > 4096) != chains)
      tb_error($sformatf("%s: layout of %0d list entries at %h does not give the intended chain", what,
                         pages - 1, list_offset));
    io_and_wait(1, opcode, 2, slba, nlb, prp1_offset, list_offset, what);
  endtask

  task automatic test_prp_chain_across_page();
    setup_request(REQ_BRING_UP, 16);
    make_pair(1, 64, 0);
    csh_tb_top.u_host_mem.read_latency = 60;
    csh_tb_top.u_host_mem.read_jitter = 60;
    csh_tb_top.u_be.latency = 40;
    stats_begin();

    // 31 entries from FF0h chain at FF8h, 30 on the next page
    chain_case(OPC_READ, 64'h400, 31, 0, 12'hFF0, 1'b1, "read, list at FF0h");
    chain_case(OPC_WRITE, 64'h500, 31, 0, 12'hFE8, 1'b1, "write, list at FE8h");
    // 64 entries from E08h, the 63rd slot chains and two spill over
    chain_case(OPC_READ, 64'h600, 63, 12'h10, 12'hE08, 1'b1, "read 256 KiB, offset 10h, list at E08h");
    chain_case(OPC_WRITE, 64'h700, 63, 12'h10, 12'hE08, 1'b1, "write 256 KiB, offset 10h, list at E08h");
    // 63 entries from E08h fill the page exactly, the last slot is data
    chain_case(OPC_READ, 64'h800, 63, 0, 12'hE08, 1'b0, "read 256 KiB, list ends at FF8h");
    chain_case(OPC_WRITE, 64'h900, 63, 0, 12'hE08, 1'b0, "write 256 KiB, list ends at FF8h");
    // A list page whose only slot is the chain pointer
    chain_case(OPC_READ, 64'hA00, 3, 0, 12'hFF8, 1'b1, "read 16 KiB, list at FF8h");
    chain_case(OPC_WRITE, 64'hB00, 2, 0, 12'hFF8, 1'b1, "write 12 KiB, list at FF8h");
    // Two entries ending at FF8h
    chain_case(OPC_WRITE, 64'hC00, 1, 12'h40, 12'hFF0, 1'b0, "write 8 KiB at offset 40h, list at FF0h");
    // A chained list read that starts inside an eight-entry group
    chain_case(OPC_READ, 64'hD00, 15, 12'h200, 12'hFC8, 1'b1, "read 64 KiB at offset 200h, list at FC8h");
    chain_case(OPC_WRITE, 64'hE00, 15, 12'h200, 12'hFC8, 1'b1, "write 64 KiB at offset 200h, list at FC8h");

    // The written data read back, through plain lists
    io_and_wait(1, OPC_READ, 2, 64'h500, 31, 0, 0, "read back 500h");
    io_and_wait(1, OPC_READ, 2, 64'h700, 63, 0, 0, "read back 700h");
    io_and_wait(1, OPC_READ, 2, 64'h900, 63, 0, 0, "read back 900h");
    io_and_wait(1, OPC_READ, 2, 64'hB00, 2, 0, 0, "read back B00h");
    io_and_wait(1, OPC_READ, 2, 64'hC00, 1, 0, 0, "read back C00h");
    io_and_wait(1, OPC_READ, 2, 64'hE00, 15, 0, 0, "read back E00h");

    // All chained shapes at once
    for (int n = 0; n < 8; n++) begin
      int unsigned uid;
      submit(1, (n % 2) ? OPC_WRITE : OPC_READ, 2, 64'h2000 + 64'(n) * 64, 31,
                                 4 * n, 12'hF80 + 8 * n, uid);
    end
    csh_tb_top.u_drv.ring(1);
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // cq_full_pending
  // --------------------------------------------------------------------------
  task automatic test_cq_full_pending();
    bit [14:0] status;
    int unsigned held[$];
    int unsigned other[$];
    longint unsigned start;
    longint unsigned other_before;

    start_shared_cq(8);
    create_sq(2, 32, 1, 0, status);
    create_sq(3, 32, 1, 0, status);
    make_pair(4, 32, 0);
    csh_tb_top.u_be.latency = 30;
    csh_tb_top.u_be.latency_jitter = 60;
    stats_begin();

    // Two SQs complete into CQ 1, which the host does not reap
    csh_tb_top.u_drv.hold_cq(1, 1'b1);
    for (int n = 0; n < 24; n++) begin
      int unsigned uid;
      submit(2 + n % 2, OPC_READ, 2, 64'(n) * 4, n % 3, 0, 0, uid);
      held.push_back(uid);
    end
    ring_pair(2, 3);

    start = cycle;
    while (csh_tb_top.u_ref.cqs[1].entries < 7 && cycle - start < 100000) @(posedge csh_tb_top.clk);
    wait_cycles(3000);
    if (csh_tb_top.u_ref.cqs[1].entries != 7)
      tb_error($sformatf("cq_full_pending: %0d entries on CQ 1 of 8 slots, expected 7",
                         csh_tb_top.u_ref.cqs[1].entries));
    foreach (held[i])
      if (!csh_tb_top.u_ref.commands[held[i]].done_seen)
        tb_error($sformatf("cq_full_pending: command %0d never reached its back-end done", held[i]));

    // CQ 4 keeps completing while CQ 1 is full
    other_before = csh_tb_top.u_ref.cqs[4].entries;
    for (int n = 0; n < 20; n++) begin
      int unsigned uid;
      submit(4, OPC_READ, 2, 64'h8000 + 64'(n) * 8, 1, 0, 0, uid);
      other.push_back(uid);
      if (n % 5 == 4) csh_tb_top.u_drv.ring(4);
    end
    wait_all(other, 50000, ST_SUCCESS, "CQ 4 read while CQ 1 is full");
    if (csh_tb_top.u_ref.cqs[4].entries - other_before != 20)
      tb_error($sformatf("cq_full_pending: %0d entries on CQ 4, expected 20",
                         csh_tb_top.u_ref.cqs[4].entries - other_before));
    if (csh_tb_top.u_ref.cqs[1].entries != 7)
      tb_error($sformatf("cq_full_pending: CQ 1 holds %0d entries before the host reaps",
                         csh_tb_top.u_ref.cqs[1].entries));

    // The host reaps, and every pending completion arrives once across three wraps
    csh_tb_top.u_drv.hold_cq(1, 1'b0);
    wait_all(held, 50000, ST_SUCCESS, "pending completion");
    wait_cycles(2000);
    if (csh_tb_top.u_ref.cqs[1].entries != 24)
      tb_error($sformatf("cq_full_pending: %0d entries on CQ 1, expected 24", csh_tb_top.u_ref.cqs[1].entries));
    if (csh_tb_top.u_drv.cqs[1].head != 0 || csh_tb_top.u_drv.cqs[1].phase != 1'b0)
      tb_error($sformatf("cq_full_pending: host CQ 1 head %0d phase %0d after 24 entries, expected head 0 phase 0",
                         csh_tb_top.u_drv.cqs[1].head, csh_tb_top.u_drv.cqs[1].phase));

    // A second fill after the wraps
    csh_tb_top.u_drv.hold_cq(1, 1'b1);
    for (int n = 0; n < 10; n++) begin
      int unsigned uid;
      submit(2 + n % 2, OPC_READ, 2, 64'h100 + 64'(n), 0, 0, 0, uid);
    end
    ring_pair(2, 3);
    wait_cycles(8000);
    if (csh_tb_top.u_ref.cqs[1].entries != 31)
      tb_error($sformatf("cq_full_pending: %0d entries on CQ 1 during the second fill, expected 31",
                         csh_tb_top.u_ref.cqs[1].entries));
    csh_tb_top.u_drv.hold_cq(1, 1'b0);
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // delete_sq_in_flight
  // --------------------------------------------------------------------------
  task automatic test_delete_sq_in_flight();
    bit [14:0] status;
    int unsigned early[$];
    int unsigned backend[$];
    int unsigned writes[$];
    longint unsigned guarded[$];
    longint unsigned sq_base;
    longint unsigned start;
    longint unsigned delete_go;
    longint unsigned delete_idle;
    int unsigned posted;
    int unsigned clean_late;
    int unsigned flagged;

    start_shared_cq(4);
    create_sq(1, 64, 1, 0, status);
    make_pair(2, 32, 0);
    sq_base = csh_tb_top.u_drv.sqs[1].base;
    csh_tb_top.u_host_mem.read_latency = 300;
    csh_tb_top.u_be.latency = 20;
    stats_begin();

    // Three entries fill CQ 1 and three more wait behind it
    csh_tb_top.u_drv.hold_cq(1, 1'b1);
    for (int n = 0; n < 6; n++) begin
      int unsigned uid;
      submit(1, OPC_READ, 2, 64'(n) * 8, 0, 0, 0, uid);
      early.push_back(uid);
    end
    csh_tb_top.u_drv.ring(1);
    start = cycle;
    while (csh_tb_top.u_ref.cqs[1].entries < 3 && cycle - start < 50000) @(posedge csh_tb_top.clk);
    foreach (early[i]) begin
      while (!csh_tb_top.u_ref.commands[early[i]].done_seen && cycle - start < 50000) @(posedge csh_tb_top.clk);
    end
    wait_cycles(500);
    if (csh_tb_top.u_ref.cqs[1].entries != 3)
      tb_error($sformatf("delete_sq_in_flight: %0d entries on CQ 1 of 4 slots, expected 3",
                         csh_tb_top.u_ref.cqs[1].entries));

    // Reads held in the back end
    csh_tb_top.u_be.latency = 1000000;
    for (int n = 0; n < 4; n++) begin
      int unsigned uid;
      submit(1, OPC_READ, 2, 64'h400 + 64'(n) * 8, 3, 0, 0, uid);
      backend.push_back(uid);
    end
    csh_tb_top.u_drv.ring(1);
    foreach (backend[i]) wait_be_seen(backend[i], 20000, "delete_sq_in_flight read");

    // Writes moving data when the deletion starts
    csh_tb_top.u_be.latency = 0;
    for (int n = 0; n < 4; n++) begin
      int unsigned uid;
      submit(1, OPC_WRITE, 2, WRITE_REGION + 64'(n) * 64, 63, 0, 0, uid);
      writes.push_back(uid);
    end
    csh_tb_top.u_drv.ring(1);
    foreach (writes[i]) wait_be_seen(writes[i], 20000, "delete_sq_in_flight write");

    // Bystander traffic on SQ 2 throughout
    corner_traffic_stop = 1'b0;
    fork
      corner_traffic(2, 40, 8, 30, 7);
    join_none

    // Delete SQ 1 while the host keeps CQ 1 full
    posted = csh_tb_top.u_ref.cqs[1].entries;
    delete_sq(1, status);
    if (status != ST_SUCCESS)
      tb_error($sformatf("delete_sq_in_flight: Delete I/O SQ completed with %s", status_name(status)));
    delete_go = qop_go_cycle;
    delete_idle = qop_idle_cycle;
    if (qop_go_op != QOP_DELETE_SQ || delete_go == 0 || delete_idle == 0)
      tb_error("delete_sq_in_flight: DELETE_SQ primitive not seen on APB");
    tb_info($sformatf("delete_sq_in_flight: DELETE_SQ started at %0d with %0d host reads open, idle at %0d",
                      delete_go, qop_go_host_reads, delete_idle));
    if (qop_go_host_reads == 0) tb_error("delete_sq_in_flight: no host read open when the deletion started");
    if (csh_tb_top.u_ref.cqs[1].entries != posted)
      tb_error($sformatf("delete_sq_in_flight: CQ 1 went from %0d to %0d entries during the deletion",
                         posted, csh_tb_top.u_ref.cqs[1].entries));

    // Write chunks returned after the deletion started carry the error flag
    clean_late = 0;
    flagged = 0;
    foreach (chunk_events[i]) begin
      if (chunk_events[i].sqid == 1 && chunk_events[i].opcode == OPC_WRITE && chunk_events[i].at > delete_go &&
          chunk_events[i].err)
        flagged++;
      if (chunk_events[i].sqid == 1 && chunk_events[i].opcode == OPC_WRITE &&
          chunk_events[i].at > delete_go + 64 && !chunk_events[i].err) begin
        if (clean_late < 4)
          tb_error($sformatf("delete_sq_in_flight: Write ctx %0d chunk %0d returned clean at %0d, after the deletion started at %0d",
                             chunk_events[i].ctx, chunk_events[i].chunk, chunk_events[i].at, delete_go));
        clean_late++;
      end
    end

    tb_info($sformatf("delete_sq_in_flight: %0d Write chunks returned with be_chunk_err after the deletion started",
                      flagged));

    // Pages of the aborted commands and the SQ itself
    open_pages(1, guarded);
    guarded.push_back(sq_base >> 12);
    forget_open(1);

    // The entries posted before the deletion are reaped as normal completions
    csh_tb_top.u_drv.hold_cq(1, 1'b0);
    wait_cycles(3000);
    foreach (early[i]) begin
      if (csh_tb_top.u_ref.commands[early[i]].completed) begin
        if (!csh_tb_top.u_drv.results[early[i]].done)
          tb_error($sformatf("delete_sq_in_flight: entry of command %0d posted before the deletion was not reaped", early[i]));
        else
          expect_status(early[i], ST_SUCCESS, "entry reaped after Delete SQ completed");
      end
    end
    if (csh_tb_top.u_ref.cqs[1].entries != posted)
      tb_error($sformatf("delete_sq_in_flight: CQ 1 received %0d entries after the deletion started",
                         csh_tb_top.u_ref.cqs[1].entries - posted));

    // The SQ is created again and works, with CIDs apart from the old ones
    create_sq(1, 64, 1, 0, status);
    if (status != ST_SUCCESS)
      tb_error($sformatf("delete_sq_in_flight: re-creating SQ 1 failed with %s", status_name(status)));
    csh_tb_top.u_drv.sqs[1].next_cid = 16'h4000;
    csh_tb_top.u_be.latency = 50;
    csh_tb_top.u_host_mem.read_latency = 60;
    corner_traffic(1, 30, 8, 50, 15);
    stop_traffic();
    drain(200000);

    foreach (guarded[i]) begin
      if (page_last_access.exists(guarded[i]) && page_last_access[guarded[i]] > delete_idle)
        tb_error($sformatf("delete_sq_in_flight: host access to page %h of deleted SQ 1 at %0d, after the deletion ended at %0d",
                           guarded[i] << 12, page_last_access[guarded[i]], delete_idle));
    end
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // cc_en_clear_mid_transfer
  // --------------------------------------------------------------------------
  task automatic test_cc_en_clear_mid_transfer();
    bit [31:0] csts;
    longint unsigned cqes_before;

    setup_request(REQ_BRING_UP, 16);
    make_pair(1, 64, 0);
    make_pair(2, 64, 0);
    csh_tb_top.u_drv.prp1_dword_pct = 30;
    csh_tb_top.u_host_mem.read_latency = 200;
    csh_tb_top.u_host_mem.write_latency = 40;
    csh_tb_top.u_be.latency = 300;
    csh_tb_top.u_be.latency_jitter = 600;
    stats_begin();

    corner_traffic_stop = 1'b0;
    fork
      corner_traffic(1, 100000, 24, 50, 63);
      corner_traffic(2, 100000, 24, 50, 31);
    join_none
    wait_cycles(8000);
    stop_traffic();
    if (host_reads_total() == 0 && host_writes_open == 0)
      tb_error("cc_en_clear_mid_transfer: no host data moving when CC.EN is cleared");
    if (be_slots_open == 0) tb_error("cc_en_clear_mid_transfer: no buffer slot held when CC.EN is cleared");
    tb_info($sformatf("cc_en_clear_mid_transfer: clearing CC.EN with %0d commands open (%s)",
                      csh_tb_top.u_ref.outstanding(), port_state()));

    // Entries already queued may still land for a short while
    csh_tb_top.u_ref.allow_implicit_all();
    cqes_before = csh_tb_top.u_ref.completions;
    cq_quiet_from = cycle + 400;
    clear_enable("cc_en_clear_mid_transfer", csts);
    if (csts[3:0] != 4'h0) tb_error($sformatf("cc_en_clear_mid_transfer: CSTS %h after the disable, expected 0", csts));
    tb_info($sformatf("cc_en_clear_mid_transfer: %0d CQ entries landed after the clear",
                      csh_tb_top.u_ref.completions - cqes_before));
    wait_cycles(3000);
    forget_queues();

    // Enabled again, the controller works
    reenable(16);
    make_pair(1, 64, 0);
    make_pair(2, 32, 0);
    csh_tb_top.u_be.latency_jitter = 100;
    fork
      corner_traffic(1, 40, 12, 50, 31);
      corner_traffic(2, 40, 12, 50, 31);
    join
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // shutdown_normal and shutdown_abrupt
  // --------------------------------------------------------------------------
  task automatic test_shutdown(input bit abrupt);
    bit [31:0] cc;
    bit [31:0] csts;
    bit [1:0] shn;
    longint unsigned start;
    longint unsigned db_errors;
    string name;
    bit drained;

    name = abrupt ? "shutdown_abrupt" : "shutdown_normal";
    shn = abrupt ? 2'b10 : 2'b01;
    setup_request(REQ_BRING_UP, 16);
    make_pair(1, 64, 0);
    make_pair(2, 8, 0);
    csh_tb_top.u_host_mem.read_latency = 150;
    csh_tb_top.u_host_mem.write_latency = 30;
    csh_tb_top.u_be.latency = 800;
    csh_tb_top.u_be.latency_jitter = 800;
    stats_begin();

    // The abrupt case also has a CQ left full with completions pending
    if (abrupt) csh_tb_top.u_drv.hold_cq(2, 1'b1);
    corner_traffic_stop = 1'b0;
    fork
      corner_traffic(1, 100000, 20, 50, 63);
      corner_traffic(2, 100000, abrupt ? 14 : 6, 50, 15);
    join_none
    wait_cycles(6000);
    stop_traffic();
    wait_fetched(50000);
    if (csh_tb_top.u_ref.outstanding() == 0 || be_cmds_open == 0)
      tb_error($sformatf("%s: nothing in flight when the shutdown is requested", name));
    tb_info($sformatf("%s: requesting shutdown with %0d commands open (%s)", name,
                      csh_tb_top.u_ref.outstanding(), port_state()));

    // Firmware is held, so the acknowledge comes when the test writes it
    csh_tb_top.u_fw.stop();
    if (abrupt) csh_tb_top.u_ref.allow_implicit_all();
    shn_ack_cycle = 0;
    csh_tb_top.u_axil.read(BAR_CC, cc);
    csh_tb_top.u_axil.write(BAR_CC, cc | (32'(shn) << 14));
    if (abrupt) cq_quiet_from = cycle + 400;

    // Drain: RDY stays 1 and SHST reads 01b throughout
    start = cycle;
    drained = 1'b0;
    while (cycle - start < 300000) begin
      csh_tb_top.u_axil.read(BAR_CSTS, csts);
      if (csts[0] !== 1'b1) tb_error($sformatf("%s: CSTS.RDY reads 0 during the shutdown (CSTS %h)", name, csts));
      if (csts[3:2] != 2'b01)
        tb_error($sformatf("%s: CSTS.SHST reads %b before the firmware acknowledge", name, csts[3:2]));
      if (csts[3:2] == 2'b10 || csts[0] !== 1'b1) break;
      if (abrupt) drained = ports_idle();
      else drained = csh_tb_top.u_ref.outstanding() == 0 && ports_idle();
      if (drained) break;
      wait_cycles(50);
    end
    if (!drained) tb_error($sformatf("%s: drain not finished after %0d cycles (%s, %0d commands open)", name,
                                     cycle - start, port_state(), csh_tb_top.u_ref.outstanding()));
    tb_info($sformatf("%s: drained after %0d cycles", name, cycle - start));

    // Still 01b without the acknowledge
    repeat (20) begin
      wait_cycles(200);
      csh_tb_top.u_axil.read(BAR_CSTS, csts);
      if (csts[0] !== 1'b1 || csts[3:2] != 2'b01)
        tb_error($sformatf("%s: CSTS %h after the drain without acknowledge, expected RDY 1 and SHST 01b", name, csts));
    end

    // 10b only after SHN_ACK
    csh_tb_top.u_apb.write(FW_SHN_ACK, 32'h1);
    start = cycle;
    do begin
      csh_tb_top.u_axil.read(BAR_CSTS, csts);
      if (csts[0] !== 1'b1) tb_error($sformatf("%s: CSTS.RDY reads 0 after the acknowledge (CSTS %h)", name, csts));
    end while (csts[3:2] != 2'b10 && csts[0] === 1'b1 && cycle - start < 20000);
    if (csts[3:2] != 2'b10)
      tb_error($sformatf("%s: CSTS.SHST %b %0d cycles after SHN_ACK, expected 10b", name, csts[3:2], cycle - start));
    if (!ports_idle()) tb_error($sformatf("%s: CSTS.SHST reads 10b with transfers open (%s)", name, port_state()));
    if (!abrupt && csh_tb_top.u_ref.outstanding() != 0)
      tb_error($sformatf("%s: CSTS.SHST reads 10b with %0d commands without a CQ entry", name,
                         csh_tb_top.u_ref.outstanding()));

    // Queues stay valid after an abrupt shutdown: the host reaps the full CQ
    // and its head doorbell is accepted
    restart_firmware();
    if (abrupt) begin
      forget_open(-1);
      db_errors = csh_tb_top.u_fw.events_seen[EVT_DB_ERR];
      csh_tb_top.u_drv.hold_cq(2, 1'b0);
      wait_cycles(6000);
      if (csh_tb_top.u_fw.events_seen[EVT_DB_ERR] != db_errors)
        tb_error($sformatf("%s: CQ head doorbell after the shutdown raised DB_ERR (info %h)", name,
                           csh_tb_top.u_fw.last_dberr_info));
      csh_tb_top.u_axil.read(BAR_CSTS, csts);
      if (csts[0] !== 1'b1 || csts[3:2] != 2'b10)
        tb_error($sformatf("%s: CSTS %h while CC.EN is 1 after the shutdown", name, csts));
    end

    // CC.EN cleared: SHST keeps reporting the shutdown until the next enable
    clear_enable(name, csts);
    if (csts[3:2] != 2'b10) tb_error($sformatf("%s: CSTS.SHST %b after the disable, expected 10b", name, csts[3:2]));
    wait_cycles(1000);
    forget_queues();
    reenable(16);
    csh_tb_top.u_axil.read(BAR_CSTS, csts);
    if (csts[3:2] != 2'b00) tb_error($sformatf("%s: CSTS.SHST %b after the next enable, expected 00b", name, csts[3:2]));
    make_pair(1, 64, 0);
    csh_tb_top.u_be.latency_jitter = 100;
    corner_traffic(1, 30, 12, 50, 31);
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // slverr_mid_write
  // --------------------------------------------------------------------------
  // Submits a 128 KiB Write whose host page 5 answers reads with SLVERR
  task automatic faulty_write(input longint unsigned slba, input int unsigned prp1_offset,
                              input int first_bad, input int last_bad, input string what);
    int unsigned uid;
    int unsigned ctx;
    bit [63:0] prp2;
    bit [63:0] page;
    bit [31:0] addr_low;
    bit [31:0] addr_high;
    longint unsigned errors_before;

    submit(1, OPC_WRITE, 2, slba, 31, prp1_offset, 0, uid);
    prp2 = {csh_tb_top.u_ref.commands[uid].sqe[9], csh_tb_top.u_ref.commands[uid].sqe[8]};
    page = csh_tb_top.u_host_mem.read_qword(prp2 + 8 * 4);
    csh_tb_top.u_host_mem.add_error(page, page + 4095, 2'b10, 1'b1, 1'b0);
    csh_tb_top.u_ref.expect_status(uid, ST_DATA_XFER_ERROR);
    errors_before = csh_tb_top.u_fw.events_seen[EVT_XFER_ERR];
    ring_and_check(1, uid, 200000, ST_DATA_XFER_ERROR, what);
    ctx = csh_tb_top.u_ref.commands[uid].be_ctx;

    // The failed chunks are flagged and stay out of flash
    for (int bad = first_bad; bad <= last_bad; bad++) begin
      bit seen;
      seen = 1'b0;
      foreach (chunk_events[i]) begin
        if (chunk_events[i].ctx == ctx && chunk_events[i].chunk == bad &&
            chunk_events[i].at >= csh_tb_top.u_ref.commands[uid].submit_cycle) begin
          seen = 1'b1;
          if (!chunk_events[i].err)
            tb_error($sformatf("%s: chunk %0d read with SLVERR returned without be_chunk_err", what, bad));
        end
      end
      if (!seen) tb_info($sformatf("%s: chunk %0d never returned (its slot may not have been sent)", what, bad));
      for (int unsigned t = 0; t < 4096; t++) begin
        longint unsigned lba;
        lba = slba + 64'(bad);
        if (csh_tb_top.u_ref.stored_flash(2, lba, t) != flash_pattern(2, lba, t)) begin
          tb_error($sformatf("%s: flash of LBA %0h (chunk %0d) was written from a failed chunk", what, lba,
                             bad));
          break;
        end
      end
    end

    // Error capture reaches firmware
    wait_event(EVT_XFER_ERR, errors_before, 10000, what);
    wait_cycles(300);
    if (csh_tb_top.u_fw.last_err_info[2:0] != 3'd2 || csh_tb_top.u_fw.last_err_info[7:6] != 2'b10 ||
        csh_tb_top.u_fw.last_err_info[15:8] != 8'(ctx) || csh_tb_top.u_fw.last_err_info[4])
      tb_error($sformatf("%s: ERR_INFO %h, expected kind DATA_READ, SLVERR, ctx %0d", what,
                         csh_tb_top.u_fw.last_err_info, ctx));
    csh_tb_top.u_apb.read(FW_ERR_ADDR_LO, addr_low);
    csh_tb_top.u_apb.read(FW_ERR_ADDR_HI, addr_high);
    if ({addr_high, addr_low} < page || {addr_high, addr_low} > page + 4095)
      tb_error($sformatf("%s: ERR_ADDR %h outside the failing page %h", what, {addr_high, addr_low}, page));
    csh_tb_top.u_host_mem.clear_errors();
  endtask

  task automatic test_slverr_mid_write();
    int unsigned good;

    setup_request(REQ_BRING_UP, 16);
    make_pair(1, 64, 0);
    csh_tb_top.u_host_mem.read_latency = 100;
    csh_tb_top.u_host_mem.read_jitter = 50;
    csh_tb_top.u_be.latency = 50;
    csh_tb_top.u_be.shuffle = 1'b0;
    stats_begin();

    // Page aligned: host page 5 is chunk 5
    faulty_write(64'h1000, 0, 5, 5, "slverr on chunk 5");

    // Dword offset: host page 5 feeds chunks 4 and 5
    faulty_write(64'h1100, 12'h600, 4, 5, "slverr at offset 600h");

    // A clean Write next to a failing one
    submit(1, OPC_WRITE, 2, 64'h1200, 15, 0, 0, good);
    faulty_write(64'h1300, 0, 5, 5, "slverr beside a clean write");
    wait_status(good, 100000, ST_SUCCESS, "clean write beside a failing one");

    // The same LBAs written cleanly and read back
    io_and_wait(1, OPC_WRITE, 2, 64'h1000, 31, 0, 0, "rewrite after slverr");
    io_and_wait(1, OPC_READ, 2, 64'h1000, 31, 0, 0, "read back after rewrite");
    io_and_wait(1, OPC_READ, 2, 64'h1200, 15, 0, 0, "read back clean write");
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // sq_fetch_error
  // --------------------------------------------------------------------------
  task automatic test_sq_fetch_error();
    int unsigned uid;
    bit [31:0] csts;
    longint unsigned start;
    longint unsigned fatal_before;
    longint unsigned xfer_before;
    longint unsigned base;
    int unsigned cmds_before;
    bit [31:0] info;
    bit [31:0] events;
    bit [31:0] addr_low;
    bit [31:0] addr_high;

    setup_request(REQ_BRING_UP, 16);
    make_pair(1, 16, 0);
    csh_tb_top.u_be.latency = 40;
    stats_begin();
    io_and_wait(1, OPC_READ, 2, 64'h10, 0, 0, 0, "read before the fetch error");

    // DECERR on every read of SQ 1
    base = csh_tb_top.u_drv.sqs[1].base;
    csh_tb_top.u_host_mem.add_error(base, base + 16 * 64 - 1, 2'b11, 1'b1, 1'b0);
    fatal_before = csh_tb_top.u_fw.events_seen[EVT_FATAL];
    cmds_before = be_cmds_per_sq[1];

    // Firmware is held, so the test reads the capture as soon as the event shows
    csh_tb_top.u_fw.stop();
    submit(1, OPC_READ, 2, 64'h20, 0, 0, 0, uid);
    submit(1, OPC_WRITE, 2, WRITE_REGION, 0, 0, 0, uid);
    csh_tb_top.u_drv.ring(1);

    start = cycle;
    do csh_tb_top.u_axil.read(BAR_CSTS, csts);
    while (!csts[1] && cycle - start < 20000);
    if (!csts[1]) tb_error($sformatf("sq_fetch_error: CSTS.CFS not set after the DECERR (CSTS %h)", csts));
    start = cycle;
    do csh_tb_top.u_apb.read(FW_EVT_STATUS, events);
    while (!events[EVT_XFER_ERR] && cycle - start < 10000);
    if (!events[EVT_XFER_ERR]) tb_error($sformatf("sq_fetch_error: XFER_ERR not raised (EVT_STATUS %h)", events));
    csh_tb_top.u_apb.read(FW_ERR_INFO, info);
    if (info[2:0] != 3'd0 || info[4] || info[7:6] != 2'b11)
      tb_error($sformatf("sq_fetch_error: ERR_INFO reads %h while XFER_ERR is set, expected kind SQ_FETCH with DECERR",
                         info));
    csh_tb_top.u_apb.write(FW_EVT_STATUS, 32'h1 << EVT_XFER_ERR);
    csh_tb_top.u_apb.read(FW_ERR_INFO, info);
    tb_info($sformatf("sq_fetch_error: ERR_INFO reads %h after XFER_ERR was cleared", info));
    wait_cycles(500);
    restart_firmware();
    wait_event(EVT_FATAL, fatal_before, 10000, "sq_fetch_error FATAL");
    csh_tb_top.u_apb.read(FW_ERR_INFO, info);
    csh_tb_top.u_apb.read(FW_ERR_ADDR_LO, addr_low);
    csh_tb_top.u_apb.read(FW_ERR_ADDR_HI, addr_high);
    if (info[2:0] != 3'd0 || info[4] || info[7:6] != 2'b11)
      tb_error($sformatf("sq_fetch_error: ERR_INFO reads %h, expected kind SQ_FETCH with DECERR", info));
    if ({addr_high, addr_low} < base || {addr_high, addr_low} >= base + 16 * 64)
      tb_error($sformatf("sq_fetch_error: ERR_ADDR %h outside SQ 1 at %h", {addr_high, addr_low}, base));

    // The poisoned entries went nowhere
    wait_cycles(3000);
    if (be_cmds_per_sq[1] != cmds_before)
      tb_error($sformatf("sq_fetch_error: %0d descriptors for SQ 1 after the failed fetch",
                         be_cmds_per_sq[1] - cmds_before));
    if (csh_tb_top.u_ref.outstanding() != 2)
      tb_error($sformatf("sq_fetch_error: %0d commands open after the failed fetch, expected the 2 dropped",
                         csh_tb_top.u_ref.outstanding()));

    // A disable clears CFS, and the controller works again
    csh_tb_top.u_host_mem.clear_errors();
    csh_tb_top.u_ref.allow_implicit_all();
    clear_enable("sq_fetch_error", csts);
    if (csts[1]) tb_error($sformatf("sq_fetch_error: CSTS.CFS still set after the disable (CSTS %h)", csts));
    forget_queues();
    reenable(16);
    make_pair(1, 32, 0);
    corner_traffic(1, 30, 8, 50, 15);
    drain(200000);

    // Again with firmware running: it clears XFER_ERR, then reads the capture
    base = csh_tb_top.u_drv.sqs[1].base;
    csh_tb_top.u_host_mem.add_error(base, base + 32 * 64 - 1, 2'b11, 1'b1, 1'b0);
    fatal_before = csh_tb_top.u_fw.events_seen[EVT_FATAL];
    xfer_before = csh_tb_top.u_fw.events_seen[EVT_XFER_ERR];
    submit(1, OPC_READ, 2, 64'h40, 0, 0, 0, uid);
    csh_tb_top.u_drv.ring(1);
    wait_event(EVT_FATAL, fatal_before, 20000, "sq_fetch_error second FATAL");
    wait_event(EVT_XFER_ERR, xfer_before, 20000, "sq_fetch_error second XFER_ERR");
    wait_cycles(300);
    if (csh_tb_top.u_fw.last_err_info[2:0] != 3'd0 || csh_tb_top.u_fw.last_err_info[7:6] != 2'b11)
      tb_error($sformatf("sq_fetch_error: ERR_INFO %h as firmware read it on XFER_ERR, expected kind SQ_FETCH with DECERR",
                         csh_tb_top.u_fw.last_err_info));
    csh_tb_top.u_host_mem.clear_errors();
    csh_tb_top.u_ref.allow_implicit_all();
    clear_enable("sq_fetch_error second", csts);
    forget_queues();
    reenable(16);
    make_pair(1, 32, 0);
    corner_traffic(1, 20, 8, 50, 15);
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // abort_cid_reuse
  // --------------------------------------------------------------------------
  task automatic test_abort_cid_reuse();
    int unsigned read_uid;
    int unsigned write_uid;
    int unsigned abort_uid;
    bit [31:0] value;
    bit [15:0] distance;
    longint unsigned start;
    sqe_t sqe;
    bit found;
    bit ok;

    setup_request(REQ_BRING_UP, 16);
    make_pair(1, 64, 0);
    csh_tb_top.u_be.latency = 50;
    csh_tb_top.u_fw.abort_wait_limit = 40000;
    stats_begin();

    // Read CID 5 completes
    csh_tb_top.u_drv.sqs[1].next_cid = 16'd5;
    submit(1, OPC_READ, 2, 64'h100, 0, 0, 0, read_uid);
    ring_and_check(1, read_uid, 50000, ST_SUCCESS, "read CID 5");

    // The Abort for it waits in the mailbox while firmware is held
    csh_tb_top.u_fw.stop();
    sqe = csh_tb_top.u_drv.admin_sqe(ADM_ABORT, csh_tb_top.u_drv.take_cid(0));
    sqe[10] = (32'd5 << 16) | 32'd1;
    csh_tb_top.u_drv.admin_submit(sqe, abort_uid);
    start = cycle;
    do begin
      wait_cycles(20);
      csh_tb_top.u_apb.read(FW_MBOX_COUNT, value);
    end while (value == 0 && cycle - start < 20000);
    if (value == 0) tb_error("abort_cid_reuse: the Abort command never reached the mailbox");

    // The host reuses CID 5 for a Write, which the back end holds
    csh_tb_top.u_be.latency = 8000;
    csh_tb_top.u_drv.sqs[1].next_cid = 16'd5;
    submit(1, OPC_WRITE, 2, WRITE_REGION, 7, 0, 0, write_uid);
    if (csh_tb_top.u_drv.results[write_uid].cid != 5) tb_error("abort_cid_reuse: the Write did not get CID 5");
    csh_tb_top.u_drv.ring(1);
    wait_be_seen(write_uid, 20000, "abort_cid_reuse write");

    // Firmware arms the slot with the Abort's own sequence number
    restart_firmware();
    wait_status(write_uid, 60000, ST_SUCCESS, "write reusing CID 5 while an abort for CID 5 is armed");
    csh_tb_top.u_apb.read(FW_ABT_STATE0, value);
    if (value[2:0] != ABT_ARMED)
      tb_error($sformatf("abort_cid_reuse: slot 0 in state %0d after the younger Write completed, expected ARMED",
                         value[2:0]));

    // The kind 0 abort carries a number the Write is younger than
    found = 1'b0;
    foreach (abort_events[i]) begin
      if (abort_events[i].kind == 2'd0 && abort_events[i].sqid == 1 && abort_events[i].cid == 5) begin
        found = 1'b1;
        distance = abort_events[i].seq - csh_tb_top.u_ref.commands[write_uid].be_seq;
        if (distance >= 1 && distance <= 16'd32767)
          tb_error($sformatf("abort_cid_reuse: be_abort sequence %0d is younger than the Write's %0d",
                             abort_events[i].seq, csh_tb_top.u_ref.commands[write_uid].be_seq));
      end
    end
    if (!found) tb_error("abort_cid_reuse: no be_abort of kind 0 for SQ 1 CID 5");

    csh_tb_top.u_drv.wait_done(abort_uid, 80000, ok);
    if (ok) begin
      expect_status(abort_uid, ST_SUCCESS, "Abort command");
      if (csh_tb_top.u_drv.results[abort_uid].dw0[0] != 1'b1)
        tb_error("abort_cid_reuse: Abort reports a command aborted");
    end
    csh_tb_top.u_be.latency = 50;
    io_and_wait(1, OPC_READ, 2, WRITE_REGION, 7, 0, 0, "read back the Write");
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // abort_hit
  // --------------------------------------------------------------------------
  task automatic test_abort_hit();
    int unsigned uid;
    bit [14:0] status;
    bit [31:0] dw0;
    sqe_t sqe;

    setup_request(REQ_BRING_UP, 16);
    make_pair(1, 64, 0);
    csh_tb_top.u_be.latency = 30000;
    stats_begin();

    // A slow Read is caught by the armed slot
    submit(1, OPC_READ, 2, 64'h200, 3, 0, 0, uid);
    csh_tb_top.u_ref.expect_status(uid, ST_ABORT_REQUESTED);
    csh_tb_top.u_drv.ring(1);
    wait_be_seen(uid, 20000, "abort_hit read");
    sqe = csh_tb_top.u_drv.admin_sqe(ADM_ABORT, 0);
    sqe[10] = (32'(csh_tb_top.u_drv.results[uid].cid) << 16) | 32'd1;
    admin(sqe, status, dw0);
    if (status != ST_SUCCESS) tb_error($sformatf("abort_hit: Abort completed with %s", status_name(status)));
    if (dw0[0] != 1'b0) tb_error($sformatf("abort_hit: Abort DW0 %h, the command was not aborted", dw0));
    wait_status(uid, 20000, ST_ABORT_REQUESTED, "aborted read");

    // The same CID afterwards is not hit
    csh_tb_top.u_be.latency = 50;
    csh_tb_top.u_drv.sqs[1].next_cid = 16'(csh_tb_top.u_drv.results[uid].cid);
    io_and_wait(1, OPC_READ, 2, 64'h300, 3, 0, 0, "read reusing the aborted CID");
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // aer_admin_reserve
  // --------------------------------------------------------------------------
  task automatic test_aer_admin_reserve();
    bit [14:0] status;
    bit [31:0] dw0;
    int unsigned aers[$];
    int unsigned io[$];
    int unsigned reached;
    int unsigned target;
    longint unsigned start;
    sqe_t sqe;

    start_shared_cq(16);
    create_sq(2, 512, 1, 0, status);
    create_sq(3, 512, 1, 0, status);
    stats_begin();

    // Firmware holds four AERs
    for (int n = 0; n < 4; n++) begin
      int unsigned uid;
      sqe = csh_tb_top.u_drv.admin_sqe(ADM_ASYNC_EVENT, csh_tb_top.u_drv.take_cid(0));
      csh_tb_top.u_drv.admin_submit(sqe, uid);
      aers.push_back(uid);
    end
    start = cycle;
    while (csh_tb_top.u_fw.held_events.size() < 4 && cycle - start < 20000) @(posedge csh_tb_top.clk);
    if (csh_tb_top.u_fw.held_events.size() != 4)
      tb_error($sformatf("aer_admin_reserve: firmware holds %0d AERs, expected 4", csh_tb_top.u_fw.held_events.size()));

    // I/O fills every I/O context behind the full CQ 1
    csh_tb_top.u_drv.hold_cq(1, 1'b1);
    csh_tb_top.u_be.latency = 20;
    for (int n = 0; n < 300; n++) begin
      int unsigned uid;
      submit(2 + n % 2, OPC_READ, 2, 64'(n) * 4, 0, 0, 0, uid);
      io.push_back(uid);
      if (n % 20 == 19) ring_pair(2, 3);
    end
    ring_pair(2, 3);
    wait_cycles(30000);
    reached = 0;
    foreach (io[i]) if (csh_tb_top.u_ref.commands[io[i]].be_seen) reached++;
    if (csh_tb_top.u_ref.cqs[1].entries != 15 || reached != 15 + NUM_CTX - ADMIN_RESERVE)
      tb_error($sformatf("aer_admin_reserve: %0d I/O commands reached the back end and %0d were posted, expected %0d and 15",
                         reached, csh_tb_top.u_ref.cqs[1].entries, 15 + NUM_CTX - ADMIN_RESERVE));

    // Abort and Delete I/O SQ complete on the admin queue. The target has its
    // done and every slot back, so no checkpoint of the abort can still meet it.
    target = 0;
    foreach (io[i])
      if (target == 0 && csh_tb_top.u_ref.commands[io[i]].sqid == 2 && csh_tb_top.u_ref.commands[io[i]].done_seen &&
          csh_tb_top.u_ref.commands[io[i]].chunks_returned == csh_tb_top.u_ref.commands[io[i]].done_slots &&
          !csh_tb_top.u_ref.commands[io[i]].completed)
        target = io[i];
    sqe = csh_tb_top.u_drv.admin_sqe(ADM_ABORT, 0);
    sqe[10] = (32'(csh_tb_top.u_drv.results[target].cid) << 16) | 32'd2;
    admin(sqe, status, dw0);
    if (status != ST_SUCCESS)
      tb_error($sformatf("aer_admin_reserve: Abort with every I/O context held ended with %s", status_name(status)));
    delete_sq(3, status);
    if (status != ST_SUCCESS)
      tb_error($sformatf("aer_admin_reserve: Delete I/O SQ with every I/O context held ended with %s",
                         status_name(status)));
    forget_open(3);
    sqe = csh_tb_top.u_drv.admin_sqe(ADM_GET_FEATURES, 0);
    sqe[10] = FID_NUM_QUEUES;
    admin(sqe, status, dw0);
    if (status != ST_SUCCESS) tb_error($sformatf("aer_admin_reserve: Get Features ended with %s", status_name(status)));

    // The host reaps, and SQ 2 finishes
    csh_tb_top.u_drv.hold_cq(1, 1'b0);
    foreach (io[i])
      if (csh_tb_top.u_ref.commands[io[i]].sqid == 2)
        wait_status(io[i], 100000, ST_SUCCESS, "SQ 2 read after the CQ was released");

    // The AERs stay with firmware until a disable
    foreach (aers[i]) forget_command(aers[i]);
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // msix_mask_queued
  // --------------------------------------------------------------------------
  task automatic test_msix_mask_queued();
    bit [31:0] value;
    longint unsigned old_addr;
    longint unsigned new_addr;
    longint unsigned read_back;
    longint unsigned entries_masked;
    longint unsigned unmask_cycle;
    longint unsigned start;
    longint unsigned new_before;

    setup_request(REQ_BRING_UP, 16);
    make_pair(1, 64, 0);
    csh_tb_top.u_ref.msix_exact = 1'b0;
    csh_tb_top.u_host_mem.ready_gap_pct = 60;
    csh_tb_top.u_host_mem.write_latency = 80;
    csh_tb_top.u_be.latency = 20;
    old_addr = msix_address(1);
    new_addr = msix_address(1) + 64'h800;
    stats_begin();

    corner_traffic_stop = 1'b0;
    fork
      corner_traffic(1, 100000, 24, 0, 15);
    join_none
    wait_cycles(4000);

    // Mask, read back, move the address
    csh_tb_top.u_drv.set_vector_mask(1, 1'b1);
    csh_tb_top.u_axil.read(BAR_MSIX + 14'h1C, value);
    read_back = cycle;
    if (value[0] != 1'b1) tb_error($sformatf("msix_mask_queued: vector 1 control reads %h after masking", value));
    csh_tb_top.u_axil.write(BAR_MSIX + 14'h10, new_addr[31:0]);
    csh_tb_top.u_axil.write(BAR_MSIX + 14'h14, new_addr[63:32]);
    csh_tb_top.u_ref.set_vector(1, new_addr, msix_data(1), 1'b1);
    new_before = msix_writes.exists(new_addr) ? msix_writes[new_addr] : 0;

    // Entries keep landing while masked, and the PBA shows the vector pending
    entries_masked = csh_tb_top.u_ref.cqs[1].entries;
    start = cycle;
    while (csh_tb_top.u_ref.cqs[1].entries < entries_masked + 3 && cycle - start < 50000) @(posedge csh_tb_top.clk);
    wait_cycles(500);
    csh_tb_top.u_axil.read(BAR_PBA, value);
    if (value[1] != 1'b1) tb_error($sformatf("msix_mask_queued: PBA %h while vector 1 is masked with entries posted", value));
    if (msix_last_write.exists(old_addr) && msix_last_write[old_addr] > read_back)
      tb_error($sformatf("msix_mask_queued: message to the old address at %0d, after the mask read returned at %0d",
                         msix_last_write[old_addr], read_back));
    if ((msix_writes.exists(new_addr) ? msix_writes[new_addr] : 0) != new_before)
      tb_error("msix_mask_queued: message to the new address while the vector is masked");

    // Unmasked, the pending message goes to the new address
    unmask_cycle = cycle;
    csh_tb_top.u_drv.set_vector_mask(1, 1'b0);
    start = cycle;
    while ((msix_writes.exists(new_addr) ? msix_writes[new_addr] : 0) == new_before && cycle - start < 20000)
      @(posedge csh_tb_top.clk);
    if ((msix_writes.exists(new_addr) ? msix_writes[new_addr] : 0) == new_before)
      tb_error("msix_mask_queued: no message at the new address after unmasking");
    stop_traffic();
    drain(200000);
    csh_tb_top.u_axil.read(BAR_PBA, value);
    if (value[1] != 1'b0) tb_error($sformatf("msix_mask_queued: PBA %h after the message was sent", value));
    if (msix_last_write.exists(old_addr) && msix_last_write[old_addr] > read_back)
      tb_error($sformatf("msix_mask_queued: message to the old address at %0d", msix_last_write[old_addr]));
    tb_info($sformatf("msix_mask_queued: %0d messages at the new address, unmasked at %0d",
                      msix_writes.exists(new_addr) ? msix_writes[new_addr] : 0, unmask_cycle));
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // reset_block_stale
  // --------------------------------------------------------------------------
  // The whole system is reset here, block and models together. Resetting the
  // block alone while traffic is in flight is not supported, so no test does it.
  task automatic test_reset_block_stale();
    csh_ref_model ref_model;
    int unsigned open_reads;
    int unsigned open_writes;
    int unsigned open_slots;

    setup_request(REQ_BRING_UP, 16);
    make_pair(1, 64, 0);
    make_pair(2, 64, 0);
    csh_tb_top.u_drv.prp1_dword_pct = 30;
    csh_tb_top.u_host_mem.read_latency = 300;
    csh_tb_top.u_host_mem.write_latency = 200;
    csh_tb_top.u_be.latency = 100;
    stats_begin();

    corner_traffic_stop = 1'b0;
    fork
      corner_traffic(1, 100000, 24, 60, 31);
      corner_traffic(2, 100000, 24, 40, 15);
    join_none
    wait_cycles(7000);

    // Writes cut by the reset leave their LBAs undefined
    corner_traffic_stop = 1'b1;
    stop_threads();
    corner_traffic_stop = 1'b0;
    ref_model = csh_tb_top.u_ref;
    foreach (ref_model.commands[uid])
      if (!ref_model.commands[uid].completed && ref_model.commands[uid].opcode == OPC_WRITE &&
          ref_model.commands[uid].to_backend)
        ref_model.mark_flash_unknown(uid);
    open_reads = host_reads_total();
    open_writes = host_writes_open;
    open_slots = be_slots_open;
    if (open_reads == 0 || open_writes + open_slots == 0)
      tb_error($sformatf("reset_block_stale: reset without traffic in flight (%s)", port_state()));
    tb_info($sformatf("reset_block_stale: reset with %s", port_state()));

    // Reset, with a BAR0 and an APB access in the first cycle after it
    stale_responses = 0;
    check_masks_first_cycle("reset_block_stale");
    wait_cycles(2000);
    if (stale_responses != 0)
      tb_error($sformatf("reset_block_stale: %0d responses from before the reset reached the block", stale_responses));

    // The system comes back and moves data both ways
    setup_request(REQ_RESTART, 16);
    make_pair(1, 64, 0);
    csh_tb_top.u_host_mem.read_latency = 80;
    csh_tb_top.u_host_mem.write_latency = 10;
    fork
      corner_traffic(1, 40, 12, 50, 31);
    join
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // identify_fw_dma
  // --------------------------------------------------------------------------
  task automatic identify_case(input int unsigned cns, input int unsigned nsid, input int unsigned offset,
                               input string what);
    int unsigned uid;
    bit [63:0] prp1;
    bit [63:0] prp2;
    sqe_t sqe;
    int unsigned bad;
    bit ok;

    csh_tb_top.u_drv.build_prps(csh_tb_top.u_ref.next_uid, 4096, offset, 0, prp1, prp2);
    sqe = csh_tb_top.u_drv.admin_sqe(ADM_IDENTIFY, csh_tb_top.u_drv.take_cid(0));
    sqe[1] = nsid;
    sqe[6] = prp1[31:0];
    sqe[7] = prp1[63:32];
    sqe[8] = prp2[31:0];
    sqe[9] = prp2[63:32];
    sqe[10] = cns;
    csh_tb_top.u_drv.submit_sqe(0, sqe, uid);
    csh_tb_top.u_ref.expect_identify(uid, cns, prp1, prp2);
    csh_tb_top.u_drv.ring(0);
    csh_tb_top.u_drv.wait_done(uid, 100000, ok);
    if (!ok) return;
    expect_status(uid, ST_SUCCESS, what);

    // Host memory holds the data
    bad = 0;
    for (int unsigned i = 0; i < 4096; i++) begin
      longint unsigned addr;
      bit [7:0] got;
      addr = (i < 4096 - offset) ? prp1 + i : prp2 + (i - (4096 - offset));
      got = csh_tb_top.u_host_mem.read_byte(addr);
      if (got != identify_byte(cns, nsid, i) && bad < 4) begin
        tb_error($sformatf("%s: byte %0d at %h is %h, expected %h", what, i, addr, got, identify_byte(cns, nsid, i)));
        bad++;
      end
    end
  endtask

  task automatic test_identify_fw_dma();
    setup_request(REQ_BRING_UP, 16);
    csh_tb_top.u_host_mem.write_latency = 60;
    csh_tb_top.u_host_mem.ready_gap_pct = 30;
    stats_begin();
    identify_case(1, 0, 0, "Identify controller at a page");
    identify_case(1, 0, 12'h104, "Identify controller at offset 104h");
    identify_case(0, 2, 0, "Identify namespace 2");
    identify_case(0, 1, 12'hFFC, "Identify namespace 1 at offset FFCh");
    make_pair(1, 16, 0);
    identify_case(1, 0, 12'h800, "Identify controller with an I/O queue present");
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // fw_stray_completion
  // --------------------------------------------------------------------------
  task automatic stray_completion(input int unsigned ctx, input string what);
    bit [31:0] value;
    longint unsigned dropped;
    longint unsigned start;
    dropped = csh_tb_top.u_fw.fw_completions_dropped;
    csh_tb_top.u_apb.write(FW_FWCPL_CTX, ctx);
    csh_tb_top.u_apb.write(FW_FWCPL_STAT, 32'h0);
    csh_tb_top.u_apb.write(FW_FWCPL_DW0, 32'hDEAD_0001);
    csh_tb_top.u_apb.write(FW_FWCPL_DW1, 32'h0);
    csh_tb_top.u_apb.write(FW_FWCPL_NDMA, 32'h0);
    csh_tb_top.u_apb.write(FW_FWCPL_CTRL, 32'h1);
    start = cycle;
    do csh_tb_top.u_apb.read(FW_FWCPL_CTRL, value);
    while (value[0] && cycle - start < 5000);
    if (value[0]) tb_error($sformatf("%s: FWCPL_CTRL GO still set", what));
    if (value[15:8] != 8'(ctx))
      tb_info($sformatf("%s: DROP_CTX reads %0d as GO falls, before the drop is reported", what, value[15:8]));

    // The context is in DROP_CTX once the event is raised
    start = cycle;
    while (csh_tb_top.u_fw.fw_completions_dropped == dropped && cycle - start < 10000) @(posedge csh_tb_top.clk);
    if (csh_tb_top.u_fw.fw_completions_dropped == dropped)
      tb_error($sformatf("%s: no FWCPL_DROP event", what));
    csh_tb_top.u_apb.read(FW_FWCPL_CTRL, value);
    if (value[15:8] != 8'(ctx))
      tb_error($sformatf("%s: FWCPL_CTRL DROP_CTX %0d after the FWCPL_DROP event, expected %0d", what,
                         value[15:8], ctx));
  endtask

  task automatic test_fw_stray_completion();
    int unsigned uid;
    int unsigned ctx;
    bit ok;

    setup_request(REQ_BRING_UP, 16);
    make_pair(1, 16, 0);
    csh_tb_top.u_be.latency = 20000;
    stats_begin();

    // A hardware Read held at the back end, then a firmware completion for its context
    submit(1, OPC_READ, 2, 64'h300, 1, 0, 0, uid);
    csh_tb_top.u_drv.ring(1);
    wait_be_seen(uid, 20000, "fw_stray_completion read");
    ctx = csh_tb_top.u_ref.commands[uid].be_ctx;
    wait_cycles(200);
    stray_completion(ctx, "completion for a hardware context");
    stray_completion((ctx + 1) % NUM_CTX, "completion for a free context");

    // The Read completes once, with its own data and status
    csh_tb_top.u_drv.wait_done(uid, 60000, ok);
    if (ok) begin
      expect_status(uid, ST_SUCCESS, "read after the stray completion");
      if (csh_tb_top.u_drv.results[uid].dw0 != 32'h0)
        tb_error($sformatf("fw_stray_completion: read completed with DW0 %h", csh_tb_top.u_drv.results[uid].dw0));
    end
    csh_tb_top.u_be.latency = 50;
    io_and_wait(1, OPC_READ, 2, 64'h400, 1, 0, 0, "read after both strays");
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // be_abort_queue_full
  // --------------------------------------------------------------------------
  localparam int unsigned ABORT_SLOT_COUNT   = 4;
  localparam int unsigned ABORT_HOLD_CYCLES  = 300;
  localparam int unsigned ABORT_GUARD_CYCLES = 6000;

  bit        abort_hold_on;
  bit        abort_delete_done;
  bit [14:0] abort_delete_status;

  task automatic arm_abort_slot(input int unsigned slot, input int unsigned sqid, input int unsigned cid,
                                input bit [15:0] seq);
    bit [11:0] base;
    base = CSH_APB_ABT_BASE + 12'(CSH_APB_ABT_STRIDE * slot);
    csh_tb_top.u_apb.write(base + CSH_APB_ABT_ID, (32'(sqid) << CSH_APB_ABT_SQID_LSB) |
                                                  (32'(cid) << CSH_APB_ABT_CID_LSB));
    csh_tb_top.u_apb.write(base + CSH_APB_ABT_SEQ, 32'(seq) << CSH_APB_ABT_SEQ_LSB);
    csh_tb_top.u_apb.write(base + CSH_APB_ABT_CTRL, 32'h1 << CSH_APB_ABT_ARM_LSB);
  endtask

  task automatic expect_slot_state(input int unsigned slot, input bit [2:0] state, input string what);
    bit [31:0] value;
    csh_tb_top.u_apb.read(CSH_APB_ABT_BASE + 12'(CSH_APB_ABT_STRIDE * slot + CSH_APB_ABT_STATE), value);
    if (value[CSH_APB_ABT_STATE_LSB+:CSH_APB_ABT_STATE_W] != state)
      tb_error($sformatf("%s: abort slot %0d in state %0d, expected %0d", what, slot,
                         value[CSH_APB_ABT_STATE_LSB+:CSH_APB_ABT_STATE_W], state));
  endtask

  function automatic string abort_text(abort_event_t record);
    return $sformatf("kind %0d SQ %0d CID %0d seq %0d", record.kind, record.sqid, record.cid, record.seq);
  endfunction

  task automatic test_be_abort_queue_full();
    int unsigned held[$];
    int unsigned doomed[$];
    abort_event_t expected[$];
    abort_event_t wanted;
    int unsigned first_event;
    int unsigned taken;
    longint unsigned sq2_entries;
    longint unsigned abort_events_seen;
    longint unsigned hold_from;
    longint unsigned arms_done;
    longint unsigned start;
    string what;

    what = "be_abort_queue_full";
    setup_request(REQ_BRING_UP, 16);
    make_pair(1, 16, 0);
    make_pair(2, 16, 0);
    csh_tb_top.u_be.latency = 200000;
    stats_begin();

    // Reads held in the back end, four on SQ 1 and two on SQ 2
    for (int n = 0; n < ABORT_SLOT_COUNT; n++) begin
      int unsigned uid;
      submit(1, OPC_READ, 2, 64'h100 + 64'(n) * 8, 0, 0, 0, uid);
      csh_tb_top.u_ref.expect_status(uid, ST_ABORT_REQUESTED);
      held.push_back(uid);
    end
    for (int n = 0; n < 2; n++) begin
      int unsigned uid;
      submit(2, OPC_READ, 2, 64'h200 + 64'(n) * 8, 1, 0, 0, uid);
      doomed.push_back(uid);
    end
    ring_pair(1, 2);
    foreach (held[i]) wait_be_seen(held[i], 20000, what);
    foreach (doomed[i]) wait_be_seen(doomed[i], 20000, what);
    sq2_entries = csh_tb_top.u_ref.cqs[2].entries;
    abort_events_seen = csh_tb_top.u_fw.events_seen[CSH_APB_EVT_ABORT];

    // The back end stops taking aborts
    csh_tb_top.u_be.abort_gap_pct = 100;
    wait_cycles(2);
    first_event = abort_events.size();
    hold_from = cycle;
    abort_hold_on = 1'b1;

    // A stalled APB write must not hang the test, so the hold has a limit
    fork
      begin
        repeat (ABORT_GUARD_CYCLES) @(posedge csh_tb_top.clk);
        if (abort_hold_on) begin
          tb_error($sformatf("%s: still holding be_abort_ready low after %0d cycles, released", what,
                             ABORT_GUARD_CYCLES));
          csh_tb_top.u_be.abort_gap_pct = 0;
          abort_hold_on = 1'b0;
        end
      end
    join_none

    // Four slots, one per held Read, each numbered just after its target
    for (int s = 0; s < ABORT_SLOT_COUNT; s++) begin
      abort_event_t record;
      record.kind = 2'd0;
      record.sqid = 1;
      record.cid = csh_tb_top.u_ref.commands[held[s]].cid;
      record.seq = csh_tb_top.u_ref.commands[held[s]].be_seq + 16'd1;
      record.at = 0;
      expected.push_back(record);
      arm_abort_slot(s, record.sqid, record.cid, record.seq);
    end
    arms_done = cycle;
    for (int s = 0; s < ABORT_SLOT_COUNT; s++) expect_slot_state(s, CSH_APB_ABT_ARMED, what);

    // Delete I/O SQ 2 sends a fifth abort while the queue is full
    abort_delete_done = 1'b0;
    fork
      begin
        delete_sq(2, abort_delete_status);
        abort_delete_done = 1'b1;
      end
    join_none
    start = cycle;
    while (!(qop_go_cycle > arms_done && qop_go_op == QOP_DELETE_SQ) && cycle - start < 20000)
      @(posedge csh_tb_top.clk);
    if (!(qop_go_cycle > arms_done && qop_go_op == QOP_DELETE_SQ))
      tb_error($sformatf("%s: DELETE_SQ of SQ 2 not started on APB", what));
    wanted.kind = 2'd1;
    wanted.sqid = 2;
    wanted.cid = 0;
    wanted.seq = 16'(qop_go_fetched);
    wanted.at = 0;
    expected.push_back(wanted);

    // Nothing moves while be_abort_ready is low
    wait_cycles(ABORT_HOLD_CYCLES);
    if (abort_events.size() != first_event)
      tb_error($sformatf("%s: %0d aborts taken while be_abort_ready was low", what,
                         abort_events.size() - first_event));
    if (!csh_tb_top.be_abort_valid)
      tb_error($sformatf("%s: be_abort_valid low with five aborts sent", what));
    else if (csh_tb_top.be_abort_kind != expected[0].kind || csh_tb_top.be_abort_sqid != expected[0].sqid ||
             csh_tb_top.be_abort_cid != expected[0].cid || csh_tb_top.be_abort_seq != expected[0].seq)
      tb_error($sformatf("%s: be_abort presents kind %0d SQ %0d CID %0d seq %0d, expected %s", what,
                         csh_tb_top.be_abort_kind, csh_tb_top.be_abort_sqid, csh_tb_top.be_abort_cid,
                         csh_tb_top.be_abort_seq, abort_text(expected[0])));
    if (abort_delete_done)
      tb_error($sformatf("%s: Delete I/O SQ 2 completed while its Reads were still at the back end", what));
    foreach (held[i])
      if (csh_tb_top.u_ref.is_complete(held[i]))
        tb_error($sformatf("%s: Read %0d of SQ 1 completed before the back end took its abort", what, i));
    tb_info($sformatf("%s: slots armed by %0d, DELETE_SQ at %0d, be_abort_ready low from %0d to %0d",
                      what, arms_done, qop_go_cycle, hold_from, cycle));

    // The back end takes the aborts again
    csh_tb_top.u_be.abort_gap_pct = 0;
    abort_hold_on = 1'b0;
    start = cycle;
    while (!abort_delete_done && cycle - start < 60000) @(posedge csh_tb_top.clk);
    if (!abort_delete_done) tb_error($sformatf("%s: Delete I/O SQ 2 not completed", what));
    else if (abort_delete_status != ST_SUCCESS)
      tb_error($sformatf("%s: Delete I/O SQ 2 completed with %s", what, status_name(abort_delete_status)));
    foreach (held[i]) wait_status(held[i], 20000, ST_ABORT_REQUESTED, "aborted read of SQ 1");
    wait_cycles(200);

    // Each abort once, in the order firmware sent them
    taken = abort_events.size() - first_event;
    if (taken != expected.size())
      tb_error($sformatf("%s: %0d aborts reached be_abort, expected %0d", what, taken, expected.size()));
    for (int i = 0; i < taken && i < expected.size(); i++) begin
      abort_event_t seen;
      seen = abort_events[first_event + i];
      if (seen.kind != expected[i].kind || seen.sqid != expected[i].sqid || seen.cid != expected[i].cid ||
          seen.seq != expected[i].seq)
        tb_error($sformatf("%s: abort %0d on be_abort is %s, expected %s", what, i, abort_text(seen),
                           abort_text(expected[i])));
      else
        tb_info($sformatf("%s: abort %0d taken at %0d, %s", what, i, seen.at, abort_text(seen)));
    end

    // Slots follow the 0007h entries, and SQ 2 posts nothing
    for (int s = 0; s < ABORT_SLOT_COUNT; s++) expect_slot_state(s, CSH_APB_ABT_ABORTED, what);
    if (csh_tb_top.u_fw.events_seen[CSH_APB_EVT_ABORT] == abort_events_seen)
      tb_error($sformatf("%s: no ABORT event after the slots resolved", what));
    foreach (doomed[i])
      if (csh_tb_top.u_ref.is_complete(doomed[i]))
        tb_error($sformatf("%s: Read %0d of deleted SQ 2 got a CQ entry", what, i));
    if (csh_tb_top.u_ref.cqs[2].entries != sq2_entries)
      tb_error($sformatf("%s: CQ 2 received %0d entries after SQ 2 was deleted", what,
                         csh_tb_top.u_ref.cqs[2].entries - sq2_entries));
    forget_open(2);

    // Disarmed slots are idle, and SQ 1 carries on
    for (int s = 0; s < ABORT_SLOT_COUNT; s++) begin
      csh_tb_top.u_apb.write(CSH_APB_ABT_BASE + 12'(CSH_APB_ABT_STRIDE * s + CSH_APB_ABT_CTRL),
                             32'h1 << CSH_APB_ABT_DISARM_LSB);
      expect_slot_state(s, CSH_APB_ABT_IDLE, what);
    end
    csh_tb_top.u_be.latency = 50;
    corner_traffic(1, 20, 8, 50, 7);
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // chunk_return_reverse
  // --------------------------------------------------------------------------
  localparam int unsigned REVERSE_CHUNKS = 8;
  localparam int unsigned REVERSE_DELAY  = 3000;
  localparam int unsigned REVERSE_SETTLE = 6000;

  // One Write whose chunk 0 lands last while the back end takes no returns
  task automatic reverse_write(input longint unsigned slba, input int unsigned prp1_offset, input string what);
    int unsigned uid;
    int unsigned ctx;
    int unsigned late;
    longint unsigned first_page;
    longint unsigned start;
    longint unsigned chunk0_aw;
    string order;

    csh_tb_top.u_be.chunk_gap_pct = 100;
    submit(1, OPC_WRITE, 2, slba, REVERSE_CHUNKS - 1, prp1_offset, 0, uid);
    first_page = {csh_tb_top.u_ref.commands[uid].sqe[7], csh_tb_top.u_ref.commands[uid].sqe[6]} & ~64'hFFF;
    csh_tb_top.u_host_mem.add_delay(first_page, first_page + PAGE_BYTES - 1, REVERSE_DELAY);
    csh_tb_top.u_drv.ring(1);
    wait_be_seen(uid, 20000, what);
    ctx = csh_tb_top.u_ref.commands[uid].be_ctx;

    // Every chunk moved and its buffer writes answered, none returned
    start = cycle;
    do begin
      @(posedge csh_tb_top.clk);
      chunk0_aw = 0;
      if (slot_page.exists({8'(ctx), 8'h00}) && buf_last_aw.exists(slot_page[{8'(ctx), 8'h00}]))
        chunk0_aw = buf_last_aw[slot_page[{8'(ctx), 8'h00}]];
    end while (!(chunk0_aw > start && host_reads_total() == 0 && buf_writes_open == 0) &&
               cycle - start < REVERSE_DELAY + REVERSE_SETTLE);
    wait_cycles(50);

    // Chunk 0 was the last to write its slot
    late = 0;
    for (int k = 1; k < REVERSE_CHUNKS; k++) begin
      int unsigned key;
      key = {8'(ctx), 8'(k)};
      if (!slot_page.exists(key) || !buf_last_aw.exists(slot_page[key]) || chunk0_aw == 0 ||
          buf_last_aw[slot_page[key]] >= chunk0_aw)
        late++;
    end
    if (late != 0 || chunk0_aw == 0)
      tb_error($sformatf("%s: chunk 0 did not write its slot after the other %0d chunks (%0d later or missing)",
                         what, REVERSE_CHUNKS - 1, late));
    if (be_slots_open != REVERSE_CHUNKS)
      tb_error($sformatf("%s: %0d slots held before the returns were let through, expected %0d", what,
                         be_slots_open, REVERSE_CHUNKS));
    tb_info($sformatf("%s: ctx %0d, chunk 0 last slot write at %0d, returns let through at %0d", what, ctx,
                      chunk0_aw, cycle));

    // The returns drain back to back
    start = chunk_events.size();
    csh_tb_top.u_be.chunk_gap_pct = 0;
    wait_status(uid, 40000, ST_SUCCESS, what);
    csh_tb_top.u_host_mem.clear_delays();
    order = "";
    for (int i = start; i < chunk_events.size(); i++)
      if (chunk_events[i].ctx == ctx) order = {order, $sformatf(" %0d@%0d", chunk_events[i].chunk, chunk_events[i].at)};
    tb_info($sformatf("%s: be_chunk order%s", what, order));
  endtask

  task automatic test_chunk_return_reverse();
    setup_request(REQ_BRING_UP, 16);
    make_pair(1, 16, 0);
    csh_tb_top.u_be.latency = 0;
    csh_tb_top.u_be.shuffle = 1'b0;
    stats_begin();

    reverse_write(WRITE_REGION, 0, "chunk_return_reverse at a page");
    reverse_write(WRITE_REGION + 64'h40, 12'h204, "chunk_return_reverse at dword offset 204h");

    // Both images read back through the Read path
    csh_tb_top.u_be.shuffle = 1'b1;
    csh_tb_top.u_be.latency = 50;
    io_and_wait(1, OPC_READ, 2, WRITE_REGION, REVERSE_CHUNKS - 1, 0, 0, "read back at a page");
    io_and_wait(1, OPC_READ, 2, WRITE_REGION + 64'h40, REVERSE_CHUNKS - 1, 0, 0, "read back at dword offset");
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  function automatic bit owns(input string name);
    case (name)
      "write_basic",
      "prp_chain_across_page",
      "cq_full_pending",
      "delete_sq_in_flight",
      "cc_en_clear_mid_transfer",
      "shutdown_normal",
      "shutdown_abrupt",
      "slverr_mid_write",
      "sq_fetch_error",
      "abort_cid_reuse",
      "abort_hit",
      "aer_admin_reserve",
      "msix_mask_queued",
      "reset_block_stale",
      "identify_fw_dma",
      "fw_stray_completion",
      "be_abort_queue_full",
      "chunk_return_reverse": return 1'b1;
      default:               return 1'b0;
    endcase
  endfunction

  task automatic run_test(input string name);
    case (name)
      "write_basic":              fork test_write_basic(); join
      "prp_chain_across_page":    fork test_prp_chain_across_page(); join
      "cq_full_pending":          fork test_cq_full_pending(); join
      "delete_sq_in_flight":      fork test_delete_sq_in_flight(); join
      "cc_en_clear_mid_transfer": fork test_cc_en_clear_mid_transfer(); join
      "shutdown_normal",
      "shutdown_abrupt":          fork test_shutdown(name == "shutdown_abrupt"); join
      "slverr_mid_write":         fork test_slverr_mid_write(); join
      "sq_fetch_error":           fork test_sq_fetch_error(); join
      "abort_cid_reuse":          fork test_abort_cid_reuse(); join
      "abort_hit":                fork test_abort_hit(); join
      "aer_admin_reserve":        fork test_aer_admin_reserve(); join
      "msix_mask_queued":         fork test_msix_mask_queued(); join
      "reset_block_stale":        fork test_reset_block_stale(); join
      "identify_fw_dma":          fork test_identify_fw_dma(); join
      "fw_stray_completion":      fork test_fw_stray_completion(); join
      "be_abort_queue_full":      fork test_be_abort_queue_full(); join
      "chunk_return_reverse":     fork test_chunk_return_reverse(); join
      default:                    tb_error($sformatf("corner test %s has no body", name));
    endcase
  endtask

  initial begin
    string name;
    if ($value$plusargs("TEST=%s", name) && owns(name)) begin
      void'($value$plusargs("SEED=%d", seed));
      void'($urandom(seed));
      run_test(name);
    end
  end

endmodule
