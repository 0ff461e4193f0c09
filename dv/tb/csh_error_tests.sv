// ============================================================================
// csh_error_tests.sv
// Top-level error and design-review tests
// ============================================================================

`timescale 1ns / 1ps

module csh_error_tests;
  import csh_tb_pkg::*;

  `include "dv/tb/csh_tb_steps.svh"

  import "DPI-C" function int csh_tb_error_count();
  import "DPI-C" function void csh_tb_error_limit(input int limit);
  import "DPI-C" function void csh_tb_error_clear();

  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  // --------------------------------------------------------------------------
  // Port monitor
  // --------------------------------------------------------------------------
  typedef struct {
    int unsigned     ctx;
    int unsigned     chunk;
    bit [31:0]       addr;
    bit              err;
    longint unsigned at;
  } slot_event_t;

  typedef struct {
    int unsigned     ctx;
    bit [7:0]        opcode;
    bit [31:0]       nsid;
    longint unsigned slba;
    int unsigned     nlb;
    bit              fua;
    int unsigned     chunks;
    int unsigned     sqid;
    int unsigned     cid;
    longint unsigned at;
  } descriptor_t;

  typedef struct {
    int unsigned     id;
    bit [1:0]        resp;
    longint unsigned at;
  } read_error_t;

  bit              watch;
  slot_event_t     slots_taken[$];
  slot_event_t     chunks_back[$];
  descriptor_t     descriptors[$];
  read_error_t     read_errors[$];
  longint unsigned host_b_taken;
  longint unsigned host_r_taken;
  longint unsigned done_taken;

  // SQ reads inside one watched address range
  longint unsigned sq_low;
  longint unsigned sq_high;
  bit              sq_read_open[32];
  longint unsigned sq_last_ar;
  longint unsigned sq_last_rlast;

  function automatic int unsigned sq_reads_open();
    int unsigned count;
    count = 0;
    foreach (sq_read_open[i]) if (sq_read_open[i]) count++;
    return count;
  endfunction

  function automatic slot_event_t slot_event(int unsigned ctx, int unsigned chunk, bit [31:0] addr, bit err);
    slot_event_t record;
    record.ctx = ctx;
    record.chunk = chunk;
    record.addr = addr;
    record.err = err;
    record.at = cycle;
    return record;
  endfunction

  always @(posedge csh_tb_top.clk) begin
    if (watch && csh_tb_top.rst_n) begin
      if (csh_tb_top.be_slot_valid && csh_tb_top.be_slot_ready)
        slots_taken.push_back(slot_event(csh_tb_top.be_slot_ctx, csh_tb_top.be_slot_chunk, csh_tb_top.be_slot_addr,
                                         csh_tb_top.be_slot_err));
      if (csh_tb_top.be_chunk_valid && csh_tb_top.be_chunk_ready)
        chunks_back.push_back(slot_event(csh_tb_top.be_chunk_ctx, csh_tb_top.be_chunk_chunk,
                                         csh_tb_top.be_chunk_addr, csh_tb_top.be_chunk_err));
      if (csh_tb_top.be_cmd_valid && csh_tb_top.be_cmd_ready) begin
        descriptor_t descriptor;
        descriptor.ctx = csh_tb_top.be_cmd_ctx;
        descriptor.opcode = csh_tb_top.be_cmd_opcode;
        descriptor.nsid = csh_tb_top.be_cmd_nsid;
        descriptor.slba = csh_tb_top.be_cmd_slba;
        descriptor.nlb = csh_tb_top.be_cmd_nlb;
        descriptor.fua = csh_tb_top.be_cmd_fua;
        descriptor.chunks = csh_tb_top.be_cmd_chunks;
        descriptor.sqid = csh_tb_top.be_cmd_sqid;
        descriptor.cid = csh_tb_top.be_cmd_cid;
        descriptor.at = cycle;
        descriptors.push_back(descriptor);
      end
      if (csh_tb_top.be_done_valid && csh_tb_top.be_done_ready) done_taken++;

      // Host read channel
      if (csh_tb_top.m_axi_host_rvalid && csh_tb_top.m_axi_host_rready) begin
        host_r_taken++;
        if (csh_tb_top.m_axi_host_rresp[1]) begin
          read_error_t read_error;
          read_error.id = csh_tb_top.m_axi_host_rid;
          read_error.resp = csh_tb_top.m_axi_host_rresp;
          read_error.at = cycle;
          read_errors.push_back(read_error);
        end
        if (csh_tb_top.m_axi_host_rlast && sq_read_open[csh_tb_top.m_axi_host_rid]) begin
          sq_read_open[csh_tb_top.m_axi_host_rid] = 1'b0;
          sq_last_rlast = cycle;
        end
      end
      if (csh_tb_top.m_axi_host_arvalid && csh_tb_top.m_axi_host_arready) begin
        longint unsigned addr;
        addr = csh_tb_top.m_axi_host_araddr;
        if (addr >= sq_low && addr < sq_high) begin
          sq_read_open[csh_tb_top.m_axi_host_arid] = 1'b1;
          sq_last_ar = cycle;
        end
        if (csh_tb_top.u_ref.list_page.exists(addr >> 12) &&
            (addr[4:0] != 5'h0 || csh_tb_top.m_axi_host_arlen > 8'd1))
          tb_error($sformatf("PRP list read at %h with ARLEN %0d, expected one or two beats from a 32-byte boundary",
                             addr, csh_tb_top.m_axi_host_arlen));
      end
      if (csh_tb_top.m_axi_host_bvalid && csh_tb_top.m_axi_host_bready) host_b_taken++;
    end
  end

  // --------------------------------------------------------------------------
  // Entry server
  // --------------------------------------------------------------------------
  // Entries are laid out and submitted in zero time by one process, so their
  // command numbers cannot interleave with the bystander traffic. Each call
  // site of the driver tasks is inlined, so there is only this one.
  typedef enum int {
    REQ_ENTRY,
    REQ_IO,
    REQ_MAKE_PAIR,
    REQ_CREATE_CQ,
    REQ_BRING_UP,
    REQ_RESTART,
    REQ_ENABLE
  } request_kind_t;

  typedef struct {
    request_kind_t   kind;
    int unsigned     ticket;
    int unsigned     qid;
    bit [7:0]        opcode;
    bit [31:0]       nsid;
    longint unsigned slba;
    int unsigned     nlb;
    int unsigned     data_bytes;
    int unsigned     prp1_offset;
    int unsigned     list_offset;
    bit              fua;
    bit [31:0]       cdw10;
    int              corrupt_slot;
    bit [11:0]       corrupt_offset;
  } entry_request_t;

  typedef struct {
    int unsigned     uid;
    bit [14:0]       status;
    bit [63:0]       prp1;
    bit [63:0]       prp2;
    longint unsigned bad_page;
  } entry_reply_t;

  entry_request_t entry_requests[$];
  entry_reply_t   entry_replies[int unsigned];
  int unsigned    entry_ticket;

  task automatic serve_entry(input entry_request_t request, output entry_reply_t reply);
    int unsigned expected;
    int unsigned length;
    int unsigned shift;
    bit [63:0] prp1;
    bit [63:0] prp2;
    sqe_t sqe;

    while (csh_tb_top.u_drv.sq_free(request.qid) == 0) @(posedge csh_tb_top.clk);
    expected = csh_tb_top.u_ref.next_uid;
    shift = csh_tb_top.u_ref.ns_shift[(request.nsid >= 1 && request.nsid <= NUM_NS) ? request.nsid : 1];
    length = (request.data_bytes != 0) ? request.data_bytes : (request.nlb + 1) << shift;
    prp1 = 64'h0;
    prp2 = 64'h0;
    reply.bad_page = 0;
    if (request.opcode != OPC_FLUSH || request.qid == 0)
      csh_tb_top.u_drv.build_prps(expected, length, request.prp1_offset, request.list_offset, prp1, prp2);
    if ((request.qid != 0 && request.opcode == OPC_WRITE) || (request.qid == 0 && request.opcode == ADM_FW_DOWNLOAD))
      csh_tb_top.u_drv.write_host_data(expected, prp1, prp2, length);

    // A list slot given an offset after the data was laid out
    if (request.corrupt_slot >= 0) begin
      bit [63:0] entry;
      entry = csh_tb_top.u_host_mem.read_qword(prp2 + 64'(8 * request.corrupt_slot));
      reply.bad_page = entry >> 12;
      csh_tb_top.u_host_mem.write_qword(prp2 + 64'(8 * request.corrupt_slot), entry + 64'(request.corrupt_offset));
    end

    if (request.qid == 0) begin
      sqe = csh_tb_top.u_drv.admin_sqe(request.opcode, csh_tb_top.u_drv.take_cid(0));
      sqe[1] = request.nsid;
      sqe[6] = prp1[31:0];
      sqe[7] = prp1[63:32];
      sqe[8] = prp2[31:0];
      sqe[9] = prp2[63:32];
      sqe[10] = request.cdw10;
    end else begin
      sqe = csh_tb_top.u_drv.io_sqe(request.opcode, csh_tb_top.u_drv.take_cid(request.qid), request.nsid,
                                    request.slba, request.nlb, prp1, prp2);
      sqe[12][30] = request.fua;
    end
    csh_tb_top.u_drv.submit_sqe(request.qid, sqe, reply.uid);
    if (reply.uid != expected)
      tb_error($sformatf("entry server: command number %0d, expected %0d", reply.uid, expected));
    if (request.qid == 0 && request.opcode == ADM_IDENTIFY)
      csh_tb_top.u_ref.expect_identify(reply.uid, request.cdw10[7:0], prp1, prp2);
    if (request.qid == 0 && request.opcode == ADM_FW_DOWNLOAD)
      csh_tb_top.u_ref.expect_host_pages(reply.uid, prp1, prp2, length);
    reply.prp1 = prp1;
    reply.prp2 = prp2;
  endtask

  task automatic serve_request(input entry_request_t request);
    entry_reply_t reply;
    reply.uid = 0;
    reply.status = ST_SUCCESS;
    reply.bad_page = 0;
    case (request.kind)
      REQ_ENTRY:     serve_entry(request, reply);
      REQ_IO:        csh_tb_top.u_drv.submit_io(request.qid, request.opcode, request.nsid, request.slba, request.nlb,
                                                int'(request.prp1_offset), int'(request.list_offset), reply.uid);
      REQ_MAKE_PAIR: csh_tb_top.u_drv.make_pair(request.qid, request.data_bytes, request.cdw10);
      REQ_CREATE_CQ: csh_tb_top.u_drv.create_cq(request.qid, request.data_bytes, request.cdw10, request.fua,
                                                reply.status);
      REQ_BRING_UP:  bring_up(request.data_bytes);
      REQ_RESTART:   restart(request.data_bytes);
      default:       csh_tb_top.u_drv.enable(request.data_bytes, 3'b000);
    endcase
    entry_replies[request.ticket] = reply;
  endtask

  // Requests that wait (a full SQ, an admin command) are served side by side
  task automatic entry_server();
    forever begin
      while (entry_requests.size() != 0) begin
        if (entry_requests[0].kind == REQ_ENTRY) begin
          serve_request(entry_requests.pop_front());
        end else begin
          fork
            automatic entry_request_t request = entry_requests.pop_front();
            serve_request(request);
          join_none
        end
      end
      #0.5;
    end
  endtask

  function automatic entry_request_t io_request(int unsigned qid, bit [7:0] opcode, bit [31:0] nsid,
                                                longint unsigned slba, int unsigned nlb,
                                                int unsigned prp1_offset, int unsigned list_offset);
    entry_request_t request;
    request.kind = REQ_ENTRY;
    request.ticket = 0;
    request.qid = qid;
    request.opcode = opcode;
    request.nsid = nsid;
    request.slba = slba;
    request.nlb = nlb;
    request.data_bytes = 0;
    request.prp1_offset = prp1_offset;
    request.list_offset = list_offset;
    request.fua = 1'b0;
    request.cdw10 = 32'h0;
    request.corrupt_slot = -1;
    request.corrupt_offset = 12'h0;
    return request;
  endfunction

  task automatic post_entry(input entry_request_t request, output entry_reply_t reply);
    entry_ticket++;
    request.ticket = entry_ticket;
    entry_requests.push_back(request);
    while (!entry_replies.exists(request.ticket)) #0.5;
    reply = entry_replies[request.ticket];
    entry_replies.delete(request.ticket);
  endtask

  task automatic entry(input entry_request_t request, output int unsigned uid);
    entry_reply_t reply;
    post_entry(request, reply);
    uid = reply.uid;
  endtask

  // prp1_offset and list_offset of -1 let the driver knobs choose
  task automatic submit(input int unsigned qid, input bit [7:0] opcode, input int unsigned nsid,
                        input longint unsigned slba, input int unsigned nlb, input int prp1_offset,
                        input int list_offset, output int unsigned uid);
    entry_request_t request;
    request = io_request(qid, opcode, nsid, slba, nlb, prp1_offset, list_offset);
    request.kind = REQ_IO;
    entry(request, uid);
  endtask

  task automatic make_pair(input int unsigned qid, input int unsigned size, input int unsigned prio);
    entry_request_t request;
    int unsigned unused;
    request = io_request(qid, 8'h0, 0, 0, 0, 0, 0);
    request.kind = REQ_MAKE_PAIR;
    request.data_bytes = size;
    request.cdw10 = prio;
    entry(request, unused);
  endtask

  task automatic create_cq(input int unsigned qid, input int unsigned size, input int unsigned vector, input bit ien,
                           output bit [14:0] status);
    entry_request_t request;
    entry_reply_t reply;
    request = io_request(qid, 8'h0, 0, 0, 0, 0, 0);
    request.kind = REQ_CREATE_CQ;
    request.data_bytes = size;
    request.cdw10 = vector;
    request.fua = ien;
    post_entry(request, reply);
    status = reply.status;
  endtask

  task automatic setup(input request_kind_t kind, input int unsigned admin_size);
    entry_request_t request;
    int unsigned unused;
    request = io_request(0, 8'h0, 0, 0, 0, 0, 0);
    request.kind = kind;
    request.data_bytes = admin_size;
    entry(request, unused);
  endtask

  task automatic io_and_wait(input int unsigned qid, input bit [7:0] opcode, input int unsigned nsid,
                             input longint unsigned slba, input int unsigned nlb, input int prp1_offset,
                             input int list_offset, input string what);
    int unsigned uid;
    submit(qid, opcode, nsid, slba, nlb, prp1_offset, list_offset, uid);
    ring_and_check(qid, uid, 200000, ST_SUCCESS, what);
  endtask

  // The model is told the status before the entry is rung
  task automatic post_failing(input entry_request_t request, input bit [14:0] status, output entry_reply_t reply);
    post_entry(request, reply);
    csh_tb_top.u_ref.expect_status(reply.uid, status);
  endtask

  // --------------------------------------------------------------------------
  // Bystander traffic
  // --------------------------------------------------------------------------
  localparam longint unsigned TRAFFIC_WRITES = 64'h2_0000;

  bit              traffic_halt;
  longint unsigned traffic_lba;

  // Reads of namespace 2 below TRAFFIC_WRITES, Writes each to fresh LBAs above it
  task automatic traffic(input int unsigned qid, input int unsigned count, input int unsigned depth,
                         input int unsigned write_pct, input int unsigned max_nlb);
    traffic_running++;
    for (int unsigned n = 0; n < count && !traffic_halt; n++) begin
      int unsigned uid;
      longint unsigned slba;
      bit [7:0] opcode;
      while ((csh_tb_top.u_drv.live_per_sq[qid] >= depth || csh_tb_top.u_drv.sq_free(qid) == 0) && !traffic_halt)
        @(posedge csh_tb_top.clk);
      if (traffic_halt) break;
      opcode = ($urandom % 100 < write_pct) ? OPC_WRITE : OPC_READ;
      if (opcode == OPC_WRITE) begin
        slba = TRAFFIC_WRITES + traffic_lba % 64'h1_FF00;
        traffic_lba += 64;
      end else begin
        slba = $urandom % (TRAFFIC_WRITES - 64);
      end
      submit(qid, opcode, 2, slba, $urandom % (max_nlb + 1), -1, -1, uid);
      csh_tb_top.u_drv.ring(qid);
      repeat ($urandom % 20) @(posedge csh_tb_top.clk);
    end
    traffic_running--;
  endtask

  // One process runs the bystander traffic that a test starts, so its body is built once
  int unsigned bystander_qid;
  int unsigned bystander_depth;
  int unsigned bystander_write_pct;
  int unsigned bystander_max_nlb;
  bit          bystander_go;

  task automatic bystander_process();
    forever begin
      wait (bystander_go);
      bystander_go = 1'b0;
      traffic(bystander_qid, 100000, bystander_depth, bystander_write_pct, bystander_max_nlb);
    end
  endtask

  task automatic start_bystander(input int unsigned qid, input int unsigned depth, input int unsigned write_pct,
                                 input int unsigned max_nlb);
    bystander_qid = qid;
    bystander_depth = depth;
    bystander_write_pct = write_pct;
    bystander_max_nlb = max_nlb;
    traffic_halt = 1'b0;
    bystander_go = 1'b1;
    wait (traffic_running != 0);
  endtask

  task automatic stop_traffic();
    traffic_halt = 1'b1;
    while (traffic_running != 0) @(posedge csh_tb_top.clk);
    traffic_halt = 1'b0;
  endtask

  bit firmware_go;

  task automatic firmware_process();
    forever begin
      wait (firmware_go);
      firmware_go = 1'b0;
      csh_tb_top.u_fw.run();
    end
  endtask

  task automatic restart_firmware();
    csh_tb_top.u_fw.halted = 1'b0;
    firmware_go = 1'b1;
    wait (!firmware_go);
  endtask

  task automatic clear_enable(input string what, output bit [31:0] csts);
    bit [31:0] cc;
    longint unsigned start;
    csh_tb_top.u_axil.read(BAR_CC, cc);
    csh_tb_top.u_axil.write(BAR_CC, cc & ~32'h1);
    start = cycle;
    do csh_tb_top.u_axil.read(BAR_CSTS, csts);
    while (csts[0] && cycle - start < 400000);
    if (csts[0]) tb_error($sformatf("%s: CSTS.RDY still 1 after CC.EN was cleared", what));
  endtask

  task automatic reenable(input int unsigned admin_size);
    setup(REQ_ENABLE, admin_size);
  endtask

  // --------------------------------------------------------------------------
  // Common steps
  // --------------------------------------------------------------------------
  task automatic wait_tracked();
    foreach (tracked_uid[i]) wait_status(tracked_uid[i], 300000, tracked_status[i], tracked_name[i]);
    tracked_uid.delete();
    tracked_status.delete();
    tracked_name.delete();
  endtask

  task automatic tracked_entry(input entry_request_t request, input bit [14:0] status, input string name,
                               output int unsigned uid);
    entry(request, uid);
    track(uid, status, name);
  endtask

  task automatic tracked_io(input int unsigned qid, input bit [7:0] opcode, input int unsigned nsid,
                            input longint unsigned slba, input int unsigned nlb, input int prp1_offset,
                            input int list_offset, input bit [14:0] status, input string name);
    int unsigned uid;
    submit(qid, opcode, nsid, slba, nlb, prp1_offset, list_offset, uid);
    track(uid, status, name);
  endtask

  task automatic tracked_flush(input int unsigned qid, input bit [31:0] nsid, input bit [14:0] status,
                               input string name, output int unsigned uid);
    tracked_entry(io_request(qid, OPC_FLUSH, nsid, 64'h0, 0, 0, 0), status, name, uid);
  endtask

  // Entries laid out on one page whatever their length
  task automatic one_page_entry(input bit [7:0] opcode, input bit [31:0] nsid, input longint unsigned slba,
                                input int unsigned nlb, input int unsigned prp1_offset, input bit [14:0] status,
                                input string name);
    entry_request_t request;
    int unsigned uid;
    request = io_request(1, opcode, nsid, slba, nlb, prp1_offset, 0);
    request.data_bytes = PAGE_BYTES;
    tracked_entry(request, status, name, uid);
  endtask

  task automatic start_test(input int unsigned admin_size);
    watch = 1'b1;
    setup(REQ_BRING_UP, admin_size);
  endtask

  // I/O queue pairs 1 and up of 64 entries, with gaps on every channel
  task automatic start_pairs(input int unsigned pairs, input int unsigned gap_pct);
    start_test(16);
    for (int unsigned qid = 1; qid <= pairs; qid++) make_pair(qid, 64, 0);
    backpressure(gap_pct);
  endtask

  // Gaps on every channel the environment drives
  function automatic void backpressure(input int unsigned pct);
    csh_tb_top.u_host_mem.ready_gap_pct = pct;
    csh_tb_top.u_host_mem.valid_gap_pct = pct;
    csh_tb_top.u_buf_mem.ready_gap_pct = pct;
    csh_tb_top.u_buf_mem.valid_gap_pct = pct;
    csh_tb_top.u_be.cmd_gap_pct = pct;
    csh_tb_top.u_be.chunk_gap_pct = pct;
    csh_tb_top.u_be.slot_gap_pct = pct;
    csh_tb_top.u_axil.resp_gap_pct = pct;
  endfunction

  function automatic int unsigned ctx_of(int unsigned uid);
    return csh_tb_top.u_ref.commands[uid].be_ctx;
  endfunction

  function automatic bit [63:0] prp2_of(int unsigned uid);
    return {csh_tb_top.u_ref.commands[uid].sqe[9], csh_tb_top.u_ref.commands[uid].sqe[8]};
  endfunction

  // Host page of list slot n of a command whose list does not chain before it
  function automatic longint unsigned list_entry_page(int unsigned uid, int unsigned slot);
    return csh_tb_top.u_host_mem.read_qword(prp2_of(uid) + 64'(8 * slot)) & ~64'hFFF;
  endfunction

  // Every returned chunk of a context since a cycle, in a range of chunk indices, carries the error flag
  task automatic expect_chunk_err(input int unsigned uid, input int unsigned first, input int unsigned last,
                                  input string what);
    int unsigned ctx;
    int unsigned returned;
    ctx = ctx_of(uid);
    returned = 0;
    foreach (chunks_back[i]) begin
      if (chunks_back[i].ctx == ctx && chunks_back[i].at >= csh_tb_top.u_ref.commands[uid].submit_cycle &&
          chunks_back[i].chunk >= first && chunks_back[i].chunk <= last) begin
        returned++;
        if (!chunks_back[i].err)
          tb_error($sformatf("%s: chunk %0d of ctx %0d returned without be_chunk_err", what, chunks_back[i].chunk, ctx));
      end
    end
    tb_info($sformatf("%s: %0d chunks in %0d..%0d returned, all with be_chunk_err", what, returned, first, last));
  endtask

  // LBAs never written keep their pattern, so a failed chunk that reached flash shows
  task automatic expect_flash_untouched(input int unsigned nsid, input longint unsigned slba, input int unsigned count,
                                        input string what);
    int unsigned shift;
    shift = csh_tb_top.u_ref.ns_shift[nsid];
    for (longint unsigned lba = slba; lba < slba + count; lba++) begin
      for (int unsigned offset = 0; offset < (1 << shift); offset++) begin
        if (csh_tb_top.u_ref.stored_flash(nsid, lba, offset) != flash_pattern(nsid, lba, offset)) begin
          tb_error($sformatf("%s: flash of ns %0d LBA %0h was written from a failed chunk", what, nsid, lba));
          return;
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Firmware registers
  // --------------------------------------------------------------------------
  task automatic wait_event_bit(input int bit_index, input int unsigned limit, input string what);
    bit [31:0] events;
    longint unsigned start;
    start = cycle;
    do begin
      csh_tb_top.u_apb.read(CSH_APB_EVT_STATUS, events);
      if (!events[bit_index]) wait_cycles(10);
    end while (!events[bit_index] && cycle - start < limit);
    if (!events[bit_index])
      tb_error($sformatf("%s: EVT_STATUS bit %0d not set within %0d cycles (EVT_STATUS %h)", what, bit_index, limit,
                         events));
  endtask

  task automatic clear_injected();
    csh_tb_top.u_host_mem.clear_errors();
    csh_tb_top.u_buf_mem.clear_errors();
    clear_event(CSH_APB_EVT_XFER_ERR);
  endtask

  // ctx < 0 skips the context field
  task automatic check_capture(input string what, input bit [2:0] kind, input bit buffer_port, input bit [1:0] resp,
                               input int ctx, input longint unsigned low, input longint unsigned high);
    bit [31:0] info;
    bit [31:0] addr_low;
    bit [31:0] addr_high;
    longint unsigned addr;
    csh_tb_top.u_apb.read(CSH_APB_ERR_INFO, info);
    csh_tb_top.u_apb.read(CSH_APB_ERR_ADDR_LO, addr_low);
    csh_tb_top.u_apb.read(CSH_APB_ERR_ADDR_HI, addr_high);
    addr = {addr_high, addr_low};
    if (info[CSH_APB_ERR_KIND_LSB+:CSH_APB_ERR_KIND_W] != kind || info[CSH_APB_ERR_BUF_LSB] != buffer_port ||
        info[CSH_APB_ERR_RESP_LSB+:CSH_APB_ERR_RESP_W] != resp ||
        (ctx >= 0 && info[CSH_APB_ERR_CTX_LSB+:CSH_APB_ERR_CTX_W] != 8'(ctx)))
      tb_error($sformatf("%s: ERR_INFO %h, expected kind %0d, buffer port %0d, response %b, ctx %0d", what, info, kind,
                         buffer_port, resp, ctx));
    if (addr < low || addr > high)
      tb_error($sformatf("%s: ERR_ADDR %h outside %h..%h", what, addr, low, high));
    tb_info($sformatf("%s: ERR_INFO %h ERR_ADDR %h", what, info, addr));
  endtask

  // Each good Flush reached the back end as opcode 00h, with no chunks, SLBA
  // and NLB, and completed after its done
  task automatic check_flushes(input int unsigned flushes[$], input string what);
    foreach (flushes[i]) begin
      bit found;
      found = 1'b0;
      foreach (descriptors[d]) begin
        if (descriptors[d].sqid == csh_tb_top.u_ref.commands[flushes[i]].sqid &&
            descriptors[d].cid == csh_tb_top.u_ref.commands[flushes[i]].cid &&
            descriptors[d].at >= csh_tb_top.u_ref.commands[flushes[i]].submit_cycle) begin
          found = 1'b1;
          if (descriptors[d].opcode != OPC_FLUSH || descriptors[d].chunks != 0 || descriptors[d].slba != 0 ||
              descriptors[d].nlb != 0)
            tb_error($sformatf("%s: flush descriptor opcode %h chunks %0d slba %0h nlb %0d", what,
                               descriptors[d].opcode, descriptors[d].chunks, descriptors[d].slba, descriptors[d].nlb));
        end
      end
      if (!found) tb_error($sformatf("%s: flush %0d never reached the back end", what, i));
      if (!csh_tb_top.u_ref.commands[flushes[i]].done_seen)
        tb_error($sformatf("%s: flush %0d completed without its back-end done", what, i));
    end
  endtask

  // ==========================================================================
  // cmd_flush_fua
  // ==========================================================================
  task automatic test_cmd_flush_fua();
    entry_request_t request;
    int unsigned uid;
    int unsigned flushes[$];
    int unsigned fua_uids[$];
    bit          fua_want[$];
    int unsigned fua_seen;
    bit [15:0]   cid;

    start_pairs(2, 20);
    csh_tb_top.u_be.latency = 150;
    csh_tb_top.u_be.latency_jitter = 150;
    stats_begin();

    // Flushes of each namespace and of all, and of namespaces that fail the check
    tracked_flush(1, 1, ST_SUCCESS, "flush of namespace 1", uid);
    flushes.push_back(uid);
    tracked_flush(2, 2, ST_SUCCESS, "flush of namespace 2", uid);
    flushes.push_back(uid);
    tracked_flush(2, 32'hFFFF_FFFF, ST_SUCCESS, "flush of all namespaces", uid);
    flushes.push_back(uid);
    tracked_flush(1, 4, ST_SUCCESS, "flush of namespace 4", uid);
    flushes.push_back(uid);
    tracked_flush(1, 3, ST_INVALID_NS, "flush of inactive namespace 3", uid);
    tracked_flush(2, 5, ST_INVALID_NS, "flush of namespace 5", uid);

    // A Flush that the back end fails
    cid = 16'h0280;
    csh_tb_top.u_drv.sqs[2].next_cid = cid;
    csh_tb_top.u_be.inject_status[(2 << 16) | cid] = ST_INTERNAL_ERROR;
    tracked_flush(2, 1, ST_INTERNAL_ERROR, "flush failed by the back end", uid);
    csh_tb_top.u_ref.expect_status(uid, ST_INTERNAL_ERROR);
    ring_pair(1, 2);

    // Writes and Reads with and without FUA on both formats, with Flushes among them
    for (int n = 0; n < 16; n++) begin
      int unsigned qid;
      int unsigned nsid;
      bit [7:0] opcode;
      qid = 1 + n % 2;
      nsid = (n % 4 < 2) ? 1 : 2;
      opcode = (n % 3 == 2) ? OPC_READ : OPC_WRITE;
      request = io_request(qid, opcode, nsid, (nsid == 1) ? 64'h8_0000 + 64'(n) * 64 : 64'h3_8000 + 64'(n) * 8,
                           (nsid == 1) ? 15 + n : 3, (n % 5 == 0) ? 12'h204 : 0, 0);
      request.fua = (n % 2 == 0);
      tracked_entry(request, ST_SUCCESS, $sformatf("%s %0d with FUA %0d", (opcode == OPC_WRITE) ? "write" : "read", n,
                                                   request.fua), uid);
      fua_uids.push_back(uid);
      fua_want.push_back(request.fua);
      if (n % 4 == 3) begin
        tracked_flush(qid, nsid, ST_SUCCESS, $sformatf("flush among writes %0d", n), uid);
        flushes.push_back(uid);
        ring_pair(1, 2);
      end
    end
    ring_pair(1, 2);
    wait_tracked();

    check_flushes(flushes, "cmd_flush_fua");

    // The FUA bit of each descriptor follows its entry
    fua_seen = 0;
    foreach (fua_uids[i]) begin
      foreach (descriptors[d]) begin
        if (descriptors[d].sqid == csh_tb_top.u_ref.commands[fua_uids[i]].sqid &&
            descriptors[d].cid == csh_tb_top.u_ref.commands[fua_uids[i]].cid &&
            descriptors[d].at >= csh_tb_top.u_ref.commands[fua_uids[i]].submit_cycle) begin
          if (descriptors[d].fua != fua_want[i])
            tb_error($sformatf("cmd_flush_fua: command %0d descriptor FUA %0d, entry FUA %0d", i,
                               descriptors[d].fua, fua_want[i]));
          if (descriptors[d].fua) fua_seen++;
        end
      end
    end
    if (fua_seen != 8) tb_error($sformatf("cmd_flush_fua: %0d descriptors with FUA set, expected 8", fua_seen));

    // Written data reads back
    for (int n = 0; n < 16; n += 3) begin
      int unsigned nsid;
      nsid = (n % 4 < 2) ? 1 : 2;
      if (n % 3 != 2)
        io_and_wait(1, OPC_READ, nsid, (nsid == 1) ? 64'h8_0000 + 64'(n) * 64 : 64'h3_8000 + 64'(n) * 8,
                                       (nsid == 1) ? 15 + n : 3, 0, 0, "read back a FUA write");
    end
    end_test(1'b1);
  endtask

  // ==========================================================================
  // cmd_flush_descriptor
  // ==========================================================================
  task automatic test_cmd_flush_descriptor();
    entry_request_t request;
    int unsigned uid;
    int unsigned flushes[$];

    start_pairs(1, 20);
    csh_tb_top.u_be.latency = 100;
    stats_begin();

    // Entries whose SLBA and NLB dwords are not 0
    request = io_request(1, OPC_FLUSH, 1, 64'h0123_4567_89AB, 16'h00FF, 0, 0);
    tracked_entry(request, ST_SUCCESS, "flush with SLBA and NLB set", uid);
    flushes.push_back(uid);
    request = io_request(1, OPC_FLUSH, 32'hFFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF, 16'hFFFF, 0, 0);
    tracked_entry(request, ST_SUCCESS, "flush of all namespaces with every SLBA and NLB bit set", uid);
    flushes.push_back(uid);
    request = io_request(1, OPC_FLUSH, 2, 64'h7, 3, 0, 0);
    tracked_entry(request, ST_SUCCESS, "flush of namespace 2 with a small SLBA and NLB", uid);
    flushes.push_back(uid);
    csh_tb_top.u_drv.ring(1);
    wait_tracked();
    check_flushes(flushes, "cmd_flush_descriptor");
    end_test(1'b1);
  endtask

  // ==========================================================================
  // cmd_lba_formats
  // ==========================================================================
  task automatic test_cmd_lba_formats();
    int unsigned     nsids[$];
    longint unsigned starts[$];
    int unsigned     counts[$];

    start_pairs(2, 20);
    csh_tb_top.u_drv.prp1_dword_pct = 30;
    csh_tb_top.u_drv.list_offset_pct = 30;
    csh_tb_top.u_host_mem.read_latency = 80;
    csh_tb_top.u_host_mem.read_jitter = 60;
    csh_tb_top.u_be.latency = 60;
    csh_tb_top.u_be.latency_jitter = 100;
    stats_begin();

    // Writes of 512 B and 4 KiB LBAs side by side, lengths not a multiple of 4 KiB among them
    for (int n = 0; n < 20; n++) begin
      int unsigned nsid;
      longint unsigned slba;
      int unsigned nlb;
      nsid = (n % 2) ? 2 : 1;
      if (nsid == 1) begin
        slba = 64'h4_0000 + 64'(n) * 64'h400 + 64'(n % 7);
        nlb = (n * 37) % 512;
      end else begin
        slba = 64'h1_0000 + 64'(n) * 64'h80;
        nlb = (n * 7) % 64;
      end
      tracked_io(1 + n % 2, OPC_WRITE, nsid, slba, nlb, -1, -1, ST_SUCCESS,
                 $sformatf("write %0d on namespace %0d", n, nsid));
      nsids.push_back(nsid);
      starts.push_back(slba);
      counts.push_back(nlb + 1);
      if (n % 4 == 3) ring_pair(1, 2);
    end
    ring_pair(1, 2);
    wait_tracked();

    // Read back in pieces that start and end inside the written ranges
    foreach (nsids[i]) begin
      longint unsigned slba;
      int unsigned nlb;
      slba = starts[i] + 64'(counts[i] / 3);
      nlb = (counts[i] - counts[i] / 3 > 1) ? counts[i] - counts[i] / 3 - 1 : 0;
      tracked_io(2 - i % 2, OPC_READ, nsids[i], slba, nlb, -1, -1, ST_SUCCESS,
                 $sformatf("read back %0d on namespace %0d", i, nsids[i]));
      tracked_io(1 + i % 2, OPC_READ, nsids[i], starts[i], counts[i] - 1, -1, -1, ST_SUCCESS,
                 $sformatf("read back all of %0d on namespace %0d", i, nsids[i]));
      if (i % 3 == 2) ring_pair(1, 2);
    end

    // Last LBAs of namespaces 1 and 4, and single 512 B LBAs
    tracked_io(1, OPC_READ, 1, 64'hF_FFFF, 0, 12'h1F0, 0, ST_SUCCESS, "last LBA of namespace 1");
    tracked_io(2, OPC_READ, 4, 64'd1020, 3, 0, 0, ST_SUCCESS, "last LBAs of namespace 4");
    tracked_io(1, OPC_WRITE, 1, 64'h4_0001, 0, 12'hE00, 0, ST_SUCCESS, "one 512 B LBA at page offset E00h");
    ring_pair(1, 2);
    wait_tracked();
    io_and_wait(2, OPC_READ, 1, 64'h4_0000, 8, 12'hFFC, 0, "read over the single LBA");
    end_test(1'b1);
  endtask

  // ==========================================================================
  // cmd_mdts_limit
  // ==========================================================================
  task automatic test_cmd_mdts_limit();
    start_pairs(1, 20);
    csh_tb_top.u_host_mem.read_latency = 60;
    csh_tb_top.u_be.latency = 80;
    stats_begin();

    // Exactly 256 KiB on both formats, in both directions
    tracked_io(1, OPC_WRITE, 1, 64'h6_0000, 511, 0, 0, ST_SUCCESS, "256 KiB write of 512 B LBAs");
    tracked_io(1, OPC_WRITE, 2, 64'h3_0000, 63, 12'h10, 12'hE08, ST_SUCCESS,
               "256 KiB write of 4 KiB LBAs at offset 10h");
    csh_tb_top.u_drv.ring(1);
    wait_tracked();
    tracked_io(1, OPC_READ, 1, 64'h6_0000, 511, 4, 8, ST_SUCCESS, "256 KiB read of 512 B LBAs");
    tracked_io(1, OPC_READ, 2, 64'h3_0000, 63, 0, 0, ST_SUCCESS, "256 KiB read of 4 KiB LBAs");

    // One LBA more fails, however the host laid out the pages
    tracked_io(1, OPC_READ, 1, 64'h6_1000, 512, 0, 0, ST_INVALID_FIELD, "read of 256 KiB plus 512 B");
    tracked_io(1, OPC_WRITE, 1, 64'h6_1000, 512, 12'h80, 0, ST_INVALID_FIELD, "write of 256 KiB plus 512 B");
    tracked_io(1, OPC_READ, 2, 64'h3_1000, 64, 0, 0, ST_INVALID_FIELD, "read of 260 KiB");
    tracked_io(1, OPC_WRITE, 2, 64'h3_1000, 64, 0, 0, ST_INVALID_FIELD, "write of 260 KiB");

    // The largest NLB, with a one-page layout
    one_page_entry(OPC_READ, 2, 64'h0, 16'hFFFF, 0, ST_INVALID_FIELD, "read with NLB FFFFh");

    // Check order: namespace before length, length before range and PRP offset
    one_page_entry(OPC_READ, 3, 64'h0, 512, 0, ST_INVALID_NS, "over-long read of inactive namespace 3");
    one_page_entry(OPC_READ, 4, 64'd1000, 64, 0, ST_INVALID_FIELD, "over-long read past the end of namespace 4");
    one_page_entry(OPC_READ, 4, 64'd1000, 63, 0, ST_LBA_RANGE, "256 KiB read past the end of namespace 4");
    one_page_entry(OPC_WRITE, 1, 64'h6_2000, 512, 2, ST_INVALID_FIELD, "over-long write with PRP1 at byte offset 2");
    csh_tb_top.u_drv.ring(1);
    wait_tracked();

    // The queue carries on
    io_and_wait(1, OPC_READ, 2, 64'h3_0010, 15, 0, 0, "read after the length faults");
    end_test(1'b1);
  endtask

  // ==========================================================================
  // prp_list_offset_chain
  // ==========================================================================
  task automatic test_prp_list_offset_chain();
    entry_request_t request;
    bit [7:0]    opcodes[10];
    int unsigned list_offsets[10];
    int unsigned prp1_offsets[10];
    int unsigned nlbs[10];
    int unsigned uid;

    start_pairs(2, 25);
    csh_tb_top.u_host_mem.read_latency = 100;
    csh_tb_top.u_host_mem.read_jitter = 100;
    csh_tb_top.u_be.latency = 40;
    csh_tb_top.u_be.latency_jitter = 80;
    stats_begin();

    // First entry inside a 32-byte group, mid-page, and near the page end so
    // the list chains at its last slot (FE0h, FE8h, F08h, E10h), or holds only
    // the chain pointer (FF8h)
    opcodes      = '{OPC_READ, OPC_WRITE, OPC_READ, OPC_WRITE, OPC_READ, OPC_WRITE, OPC_READ, OPC_WRITE, OPC_READ,
                     OPC_WRITE};
    list_offsets = '{12'h008, 12'h018, 12'h7F8, 12'hFE0, 12'hFE8, 12'hFF8, 12'hF08, 12'hE10, 12'h100, 12'hFF0};
    prp1_offsets = '{0, 4, 12'h200, 0, 12'hFFC, 12'h10, 0, 12'h100, 0, 12'h40};
    nlbs         = '{7, 15, 31, 15, 31, 7, 63, 63, 2, 2};
    for (int n = 0; n < 10; n++) begin
      request = io_request(1 + n % 2, opcodes[n], 2, 64'h2_8000 + 64'(n) * 64, nlbs[n], prp1_offsets[n],
                           list_offsets[n]);
      tracked_entry(request, ST_SUCCESS, $sformatf("%s of %0d KiB, PRP1 offset %h, list at %h",
                                                   (opcodes[n] == OPC_READ) ? "read" : "write",
                                                   4 * (nlbs[n] + 1), prp1_offsets[n], list_offsets[n]), uid);
      if (n % 3 == 2) ring_pair(1, 2);
    end
    ring_pair(1, 2);
    wait_tracked();

    // The writes read back through the same shapes
    for (int n = 1; n < 10; n += 2) begin
      request = io_request(2, OPC_READ, 2, 64'h2_8000 + 64'(n) * 64, nlbs[n], prp1_offsets[n - 1],
                           list_offsets[n - 1]);
      tracked_entry(request, ST_SUCCESS, $sformatf("read back write %0d", n), uid);
    end
    csh_tb_top.u_drv.ring(2);
    wait_tracked();
    end_test(1'b1);
  endtask

  // ==========================================================================
  // prp_entry_offset
  // ==========================================================================
  task automatic test_prp_entry_offset();
    entry_request_t  request;
    entry_reply_t    reply;
    int unsigned     bad_uids[$];
    longint unsigned bad_pages[$];
    longint unsigned bad_before[$];
    int unsigned     bad_first[$];
    int unsigned     bad_last[$];
    int unsigned     uid;

    start_pairs(2, 20);
    csh_tb_top.u_host_mem.read_latency = 80;
    csh_tb_top.u_host_mem.read_jitter = 60;
    csh_tb_top.u_be.latency = 30;
    stats_begin();

    for (int n = 0; n < 6; n++) begin
      int unsigned first_chunk;
      int unsigned last_chunk;
      case (n)
        // Slot 2 of a Read at offset 200h, page 3 is chunk 3
        0: begin
          request = io_request(1, OPC_READ, 2, 64'h500, 7, 0, 0);
          request.corrupt_slot = 2;
          request.corrupt_offset = 12'h200;
          first_chunk = 3;
          last_chunk = 3;
        end
        // Slot 4 of a Write at offset 8
        1: begin
          request = io_request(2, OPC_WRITE, 2, 64'h3_A000, 15, 0, 0);
          request.corrupt_slot = 4;
          request.corrupt_offset = 12'h008;
          first_chunk = 5;
          last_chunk = 5;
        end
        // The chain pointer at FF8h, all chunks behind it
        2: begin
          request = io_request(1, OPC_READ, 2, 64'h600, 15, 0, 12'hFE0);
          request.corrupt_slot = 3;
          request.corrupt_offset = 12'h100;
          first_chunk = 4;
          last_chunk = 15;
        end
        // The last entry of a Read at PRP1 offset 400h
        3: begin
          request = io_request(2, OPC_READ, 2, 64'h700, 15, 12'h400, 0);
          request.corrupt_slot = 15;
          request.corrupt_offset = 12'h004;
          first_chunk = 15;
          last_chunk = 15;
        end
        // The first entry of a Write
        4: begin
          request = io_request(1, OPC_WRITE, 2, 64'h3_A100, 7, 0, 12'h40);
          request.corrupt_slot = 0;
          request.corrupt_offset = 12'hFF8;
          first_chunk = 1;
          last_chunk = 1;
        end
        // A chain pointer of a Write, with the list starting at FF0h
        default: begin
          request = io_request(2, OPC_WRITE, 2, 64'h3_A200, 7, 0, 12'hFF0);
          request.corrupt_slot = 1;
          request.corrupt_offset = 12'h800;
          first_chunk = 2;
          last_chunk = 7;
        end
      endcase
      post_entry(request, reply);
      track(reply.uid, ST_PRP_OFFSET, $sformatf("list slot %0d at offset %h", request.corrupt_slot,
                                                 request.corrupt_offset));
      bad_uids.push_back(reply.uid);
      bad_pages.push_back(reply.bad_page);
      bad_before.push_back(csh_tb_top.u_corner_tests.page_last_access.exists(reply.bad_page) ?
                           csh_tb_top.u_corner_tests.page_last_access[reply.bad_page] : 0);
      bad_first.push_back(first_chunk);
      bad_last.push_back(last_chunk);

      // Clean commands among the faulty ones
      submit(1 + n % 2, (n % 2) ? OPC_WRITE : OPC_READ, 2, 64'h3_B000 + 64'(n) * 32, 15, 0,
                                12'h80, uid);
      track(uid, ST_SUCCESS, $sformatf("clean command %0d", n));
    end
    ring_pair(1, 2);
    wait_tracked();

    foreach (bad_uids[i]) begin
      longint unsigned last;
      last = csh_tb_top.u_corner_tests.page_last_access.exists(bad_pages[i]) ?
             csh_tb_top.u_corner_tests.page_last_access[bad_pages[i]] : 0;
      if (last != bad_before[i])
        tb_error($sformatf("prp_entry_offset: case %0d, host access at cycle %0d to page %h named by the bad entry",
                           i, last, bad_pages[i] << 12));
      if (csh_tb_top.u_ref.commands[bad_uids[i]].be_seen)
        expect_chunk_err(bad_uids[i], bad_first[i], bad_last[i], $sformatf("prp_entry_offset case %0d", i));
    end
    expect_flash_untouched(2, 64'h3_A000 + 5, 1, "prp_entry_offset write, slot 4");
    expect_flash_untouched(2, 64'h3_A100 + 1, 1, "prp_entry_offset write, slot 0");
    expect_flash_untouched(2, 64'h3_A200 + 2, 6, "prp_entry_offset write, chain pointer");
    end_test(1'b1);
  endtask

  // ==========================================================================
  // prp_list_read_error
  // ==========================================================================
  task automatic test_prp_list_read_error();
    entry_request_t request;
    entry_reply_t   reply;
    int unsigned    uid;
    longint unsigned list_page;
    longint unsigned second_page;
    int unsigned    logged;

    start_pairs(1, 20);
    csh_tb_top.u_host_mem.read_latency = 80;
    csh_tb_top.u_be.latency = 30;
    stats_begin();
    io_and_wait(1, OPC_READ, 2, 64'h100, 15, 0, 0, "read before the list errors");

    // Firmware is held, so the capture is read as the error left it
    csh_tb_top.u_fw.stop();

    // SLVERR on the only list page of a Read
    request = io_request(1, OPC_READ, 2, 64'h200, 15, 0, 12'h30);
    post_failing(request, ST_DATA_XFER_ERROR, reply);
    list_page = reply.prp2 & ~64'hFFF;
    csh_tb_top.u_host_mem.add_error(list_page, list_page + 4095, RESP_SLVERR, 1'b1, 1'b0);
    ring_and_check(1, reply.uid, 100000, ST_DATA_XFER_ERROR, "SLVERR on the list of a read");
    wait_event_bit(CSH_APB_EVT_XFER_ERR, 5000, "prp_list_read_error SLVERR");
    check_capture("SLVERR on a list read", CSH_APB_ERR_PRP_LIST, 1'b0, RESP_SLVERR,
                  csh_tb_top.u_ref.commands[reply.uid].be_seen ? int'(ctx_of(reply.uid)) : -1,
                  list_page, list_page + 4095);
    if (csh_tb_top.u_ref.commands[reply.uid].be_seen) expect_chunk_err(reply.uid, 1, 15, "SLVERR on the list of a read");
    clear_injected();

    // DECERR on the chained second list page of a Write only
    request = io_request(1, OPC_WRITE, 1, 64'h9_0000, 255, 0, 12'hFE0);
    post_failing(request, ST_DATA_XFER_ERROR, reply);
    second_page = csh_tb_top.u_host_mem.read_qword((reply.prp2 & ~64'hFFF) + 12'hFF8) & ~64'hFFF;
    csh_tb_top.u_host_mem.add_error(second_page, second_page + 4095, RESP_DECERR, 1'b1, 1'b0);
    ring_and_check(1, reply.uid, 100000, ST_DATA_XFER_ERROR, "DECERR on the chained list of a write");
    wait_event_bit(CSH_APB_EVT_XFER_ERR, 5000, "prp_list_read_error DECERR");
    check_capture("DECERR on a chained list read", CSH_APB_ERR_PRP_LIST, 1'b0, RESP_DECERR,
                  int'(ctx_of(reply.uid)), second_page, second_page + 4095);
    expect_chunk_err(reply.uid, 4, 31, "DECERR on the chained list of a write");
    expect_flash_untouched(1, 64'h9_0000 + 32, 224, "DECERR on the chained list");
    clear_injected();

    // With firmware running, it sees the event and reads the capture
    restart_firmware();
    logged = csh_tb_top.u_fw.err_log.size();
    request = io_request(1, OPC_READ, 2, 64'h300, 31, 12'h100, 12'h200);
    post_failing(request, ST_DATA_XFER_ERROR, reply);
    list_page = reply.prp2 & ~64'hFFF;
    csh_tb_top.u_host_mem.add_error(list_page, list_page + 4095, RESP_SLVERR, 1'b1, 1'b0);
    ring_and_check(1, reply.uid, 100000, ST_DATA_XFER_ERROR, "list error seen by firmware");
    wait_cycles(2000);
    if (csh_tb_top.u_fw.err_log.size() == logged) begin
      tb_error("prp_list_read_error: firmware saw no XFER_ERR for the list error");
    end else begin
      bit [31:0] info;
      info = csh_tb_top.u_fw.err_log[logged].info;
      if (info[2:0] != CSH_APB_ERR_PRP_LIST || info[7:6] != RESP_SLVERR ||
          csh_tb_top.u_fw.err_log[logged].addr < list_page || csh_tb_top.u_fw.err_log[logged].addr > list_page + 4095)
        tb_error($sformatf("prp_list_read_error: firmware read ERR_INFO %h ERR_ADDR %h", info,
                           csh_tb_top.u_fw.err_log[logged].addr));
    end
    csh_tb_top.u_host_mem.clear_errors();
    io_and_wait(1, OPC_READ, 2, 64'h300, 31, 12'h100, 12'h200, "same read without the error");
    end_test(1'b1);
  endtask

  // ==========================================================================
  // host_b_error_read_data
  // ==========================================================================
  task automatic test_host_b_error_read_data();
    entry_request_t request;
    entry_reply_t   reply;
    longint unsigned page;

    start_pairs(1, 20);
    csh_tb_top.u_host_mem.write_latency = 40;
    csh_tb_top.u_be.latency = 40;
    stats_begin();
    io_and_wait(1, OPC_READ, 2, 64'h100, 7, 0, 0, "read before the write errors");
    csh_tb_top.u_fw.stop();

    // SLVERR on the host page of chunk 3
    request = io_request(1, OPC_READ, 2, 64'h400, 7, 0, 0);
    post_failing(request, ST_DATA_XFER_ERROR, reply);
    page = list_entry_page(reply.uid, 2);
    csh_tb_top.u_host_mem.add_error(page, page + 4095, RESP_SLVERR, 1'b0, 1'b1);
    ring_and_check(1, reply.uid, 100000, ST_DATA_XFER_ERROR, "SLVERR on a read's data write");
    wait_event_bit(CSH_APB_EVT_XFER_ERR, 5000, "host_b_error_read_data SLVERR");
    check_capture("SLVERR on a data write", CSH_APB_ERR_DATA_WRITE, 1'b0, RESP_SLVERR, int'(ctx_of(reply.uid)), page,
                  page + 4095);
    expect_chunk_err(reply.uid, 3, 3, "SLVERR on a read's data write");
    clear_injected();

    // DECERR on the PRP2 page of a Read of 512 B LBAs at offset 800h
    request = io_request(1, OPC_READ, 1, 64'h1000, 7, 12'h800, 0);
    post_failing(request, ST_DATA_XFER_ERROR, reply);
    page = reply.prp2 & ~64'hFFF;
    csh_tb_top.u_host_mem.add_error(page, page + 4095, RESP_DECERR, 1'b0, 1'b1);
    ring_and_check(1, reply.uid, 100000, ST_DATA_XFER_ERROR, "DECERR on a read's data write");
    wait_event_bit(CSH_APB_EVT_XFER_ERR, 5000, "host_b_error_read_data DECERR");
    check_capture("DECERR on a data write", CSH_APB_ERR_DATA_WRITE, 1'b0, RESP_DECERR, int'(ctx_of(reply.uid)), page,
                  page + 4095);
    clear_injected();

    // Clean reads afterwards
    restart_firmware();
    io_and_wait(1, OPC_READ, 2, 64'h400, 7, 0, 0, "read again without the error");
    io_and_wait(1, OPC_READ, 1, 64'h1000, 7, 12'h800, 0, "read of 512 B LBAs again");
    end_test(1'b1);
  endtask

  // ==========================================================================
  // host_b_error_cq_write
  // ==========================================================================
  task automatic cq_write_error(input bit [1:0] resp, input string what);
    int unsigned uid;
    int unsigned later;
    longint unsigned base;
    longint unsigned entry_addr;
    int unsigned fetch_before;
    bit [31:0] csts;
    bit [31:0] events;
    longint unsigned start;

    io_and_wait(1, OPC_READ, 2, 64'h40, 1, 0, 0, {what, ": read before the error"});
    csh_tb_top.u_fw.stop();
    base = csh_tb_top.u_drv.cqs[1].base;
    entry_addr = base + 64'(csh_tb_top.u_ref.cqs[1].tail) * 16;
    csh_tb_top.u_host_mem.add_error(base, base + 16 * 16 - 1, resp, 1'b0, 1'b1);
    submit(1, OPC_READ, 2, 64'h80, 1, 0, 0, uid);
    csh_tb_top.u_drv.ring(1);

    start = cycle;
    do csh_tb_top.u_axil.read(BAR_CSTS, csts);
    while (!csts[1] && cycle - start < 50000);
    if (!csts[1]) tb_error($sformatf("%s: CSTS.CFS not set after the CQ entry write failed (CSTS %h)", what, csts));
    wait_event_bit(CSH_APB_EVT_XFER_ERR, 5000, what);
    csh_tb_top.u_apb.read(CSH_APB_EVT_STATUS, events);
    if (!events[CSH_APB_EVT_FATAL]) tb_error($sformatf("%s: FATAL not raised (EVT_STATUS %h)", what, events));
    check_capture(what, CSH_APB_ERR_CQ_WRITE, 1'b0, resp, -1, entry_addr, entry_addr);

    // Fetching has stopped
    fetch_before = csh_tb_top.u_ref.sqs[1].fetch;
    submit(1, OPC_READ, 2, 64'hC0, 0, 0, 0, later);
    submit(1, OPC_READ, 2, 64'hC8, 0, 0, 0, later);
    csh_tb_top.u_drv.ring(1);
    wait_cycles(4000);
    if (csh_tb_top.u_ref.sqs[1].fetch != fetch_before)
      tb_error($sformatf("%s: SQ 1 fetched from slot %0d to %0d after CSTS.CFS was set", what, fetch_before,
                         csh_tb_top.u_ref.sqs[1].fetch));

    // A disable clears CFS, and the controller is enabled again
    clear_injected();
    restart_firmware();
    csh_tb_top.u_ref.allow_implicit_all();
    clear_enable(what, csts);
    if (csts[1]) tb_error($sformatf("%s: CSTS.CFS still set after the disable (CSTS %h)", what, csts));
    csh_tb_top.u_corner_tests.forget_queues();
    // Whether a message follows a failed entry is not specified
    foreach (csh_tb_top.u_ref.vectors[v]) csh_tb_top.u_ref.vectors[v].owed = 0;
    reenable(16);
    make_pair(1, 16, 0);
  endtask

  task automatic test_host_b_error_cq_write();
    start_test(16);
    make_pair(1, 16, 0);
    backpressure(20);
    csh_tb_top.u_be.latency = 40;
    stats_begin();
    cq_write_error(RESP_SLVERR, "SLVERR on a CQ entry write");
    cq_write_error(RESP_DECERR, "DECERR on a CQ entry write");
    traffic(1, 30, 8, 50, 15);
    end_test(1'b1);
  endtask

  // ==========================================================================
  // buf_read_error and buf_write_error
  // ==========================================================================
  localparam bit [31:0] SLOT_SPAN = BUF_SLOTS * CHUNK_BYTES;

  // ctx is checked against the slots the back end gave the command
  function automatic bit slot_of_ctx(int unsigned uid, bit [31:0] addr, bit exact);
    foreach (slots_taken[i]) begin
      if (slots_taken[i].ctx == ctx_of(uid) && slots_taken[i].at >= csh_tb_top.u_ref.commands[uid].submit_cycle &&
          (exact ? addr == slots_taken[i].addr : addr >= slots_taken[i].addr && addr < slots_taken[i].addr + 4096))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_buffer_capture(input int unsigned uid, input bit [2:0] kind, input bit [1:0] resp,
                                      input string what);
    bit [31:0] addr_low;
    check_capture(what, kind, 1'b1, resp, int'(ctx_of(uid)), BUF_SLOT_BASE, BUF_SLOT_BASE + SLOT_SPAN - 1);
    csh_tb_top.u_apb.read(CSH_APB_ERR_ADDR_LO, addr_low);
    if (!slot_of_ctx(uid, addr_low, kind == CSH_APB_ERR_BUF_WRITE))
      tb_error($sformatf("%s: ERR_ADDR %h is not %s a slot of ctx %0d", what, addr_low,
                         (kind == CSH_APB_ERR_BUF_WRITE) ? "the address of" : "inside", ctx_of(uid)));
  endtask

  // Firmware is held, so each capture is read as the error left it
  task automatic start_buffer_test();
    start_pairs(2, 20);
    csh_tb_top.u_be.latency = 40;
    csh_tb_top.u_be.latency_jitter = 60;
    stats_begin();
    csh_tb_top.u_fw.stop();
  endtask

  task automatic test_buf_read_error();
    entry_request_t request;
    entry_reply_t   reply;

    start_buffer_test();

    // Writes on SQ 2 only write the buffer, so they run clean beside the failing Reads
    start_bystander(2, 8, 100, 15);

    for (int n = 0; n < 2; n++) begin
      bit [1:0] resp;
      resp = n ? RESP_DECERR : RESP_SLVERR;
      csh_tb_top.u_buf_mem.add_error(BUF_SLOT_BASE, BUF_SLOT_BASE + SLOT_SPAN - 1, resp, 1'b1, 1'b0);
      request = io_request(1, OPC_READ, n ? 1 : 2, 64'h800, n ? 31 : 3, n ? 12'h1C : 0, 0);
      post_failing(request, ST_INTERNAL_ERROR, reply);
      ring_and_check(1, reply.uid, 100000, ST_INTERNAL_ERROR, $sformatf("buffer read response %b", resp));
      wait_event_bit(CSH_APB_EVT_XFER_ERR, 5000, "buf_read_error");
      check_buffer_capture(reply.uid, CSH_APB_ERR_BUF_READ, resp, $sformatf("buffer read response %b", resp));
      expect_chunk_err(reply.uid, 0, 3, $sformatf("buffer read response %b", resp));
      clear_injected();
    end

    stop_traffic();
    restart_firmware();
    io_and_wait(1, OPC_READ, 2, 64'h800, 3, 0, 0, "read after the buffer errors");
    end_test(1'b1);
  endtask

  task automatic test_buf_write_error();
    entry_request_t  request;
    entry_reply_t    reply;
    longint unsigned page;

    start_buffer_test();

    // Reads on SQ 2 only read the buffer, so they run clean beside the failing Writes
    start_bystander(2, 8, 0, 15);

    for (int n = 0; n < 2; n++) begin
      bit [1:0] resp;
      longint unsigned slba;
      resp = n ? RESP_DECERR : RESP_SLVERR;
      slba = 64'hA_0000 + 64'(n) * 64'h100;
      csh_tb_top.u_buf_mem.add_error(BUF_SLOT_BASE, BUF_SLOT_BASE + SLOT_SPAN - 1, resp, 1'b0, 1'b1);
      request = io_request(1, OPC_WRITE, 1, slba, 31, n ? 12'h404 : 0, 0);
      post_failing(request, ST_INTERNAL_ERROR, reply);
      ring_and_check(1, reply.uid, 100000, ST_INTERNAL_ERROR, $sformatf("buffer write response %b", resp));
      wait_event_bit(CSH_APB_EVT_XFER_ERR, 5000, "buf_write_error");
      check_buffer_capture(reply.uid, CSH_APB_ERR_BUF_WRITE, resp, $sformatf("buffer write response %b", resp));
      expect_chunk_err(reply.uid, 0, 4, $sformatf("buffer write response %b", resp));
      expect_flash_untouched(1, slba, 32, $sformatf("buffer write response %b", resp));
      clear_injected();
    end

    // A host read error outranks a buffer write error of the same chunk
    csh_tb_top.u_buf_mem.add_error(BUF_SLOT_BASE, BUF_SLOT_BASE + SLOT_SPAN - 1, RESP_SLVERR, 1'b0, 1'b1);
    request = io_request(1, OPC_WRITE, 2, 64'h3_C000, 0, 0, 0);
    post_failing(request, ST_DATA_XFER_ERROR, reply);
    page = reply.prp1 & ~64'hFFF;
    csh_tb_top.u_host_mem.add_error(page, page + 4095, RESP_SLVERR, 1'b1, 1'b0);
    ring_and_check(1, reply.uid, 100000, ST_DATA_XFER_ERROR, "host and buffer errors on one write chunk");
    expect_flash_untouched(2, 64'h3_C000, 1, "host and buffer errors on one write chunk");
    clear_injected();

    stop_traffic();
    restart_firmware();
    io_and_wait(1, OPC_WRITE, 1, 64'hA_0000, 31, 0, 0, "write after the buffer errors");
    io_and_wait(1, OPC_READ, 1, 64'hA_0000, 31, 0, 0, "read back after the buffer errors");
    end_test(1'b1);
  endtask

  // ==========================================================================
  // fw_dma_identify
  // ==========================================================================
  task automatic identify_checked(input int unsigned cns, input int unsigned nsid, input int unsigned offset,
                                  input string what);
    entry_request_t request;
    entry_reply_t   reply;
    longint unsigned start;
    int unsigned missing;

    request = io_request(0, ADM_IDENTIFY, nsid, 0, 0, offset, 0);
    request.data_bytes = PAGE_BYTES;
    request.cdw10 = cns;
    post_entry(request, reply);
    csh_tb_top.u_drv.ring(0);

    // Look at host memory in the cycle the CQ entry lands
    start = cycle;
    while (!csh_tb_top.u_ref.commands[reply.uid].completed && cycle - start < 200000) @(posedge csh_tb_top.clk);
    if (!csh_tb_top.u_ref.commands[reply.uid].completed) begin
      tb_error($sformatf("%s: no CQ entry within 200000 cycles", what));
      return;
    end
    missing = 0;
    for (int unsigned i = 0; i < PAGE_BYTES; i++) begin
      longint unsigned addr;
      addr = (i < PAGE_BYTES - offset) ? reply.prp1 + i : reply.prp2 + (i - (PAGE_BYTES - offset));
      if (csh_tb_top.u_host_mem.read_byte(addr) != identify_byte(cns, nsid, i)) missing++;
    end
    if (missing != 0) tb_error($sformatf("%s: %0d data bytes not in host memory when the CQ entry landed", what, missing));
    wait_status(reply.uid, 20000, ST_SUCCESS, what);
  endtask

  task automatic test_fw_dma_identify();
    start_pairs(1, 30);
    csh_tb_top.u_host_mem.write_latency = 80;
    csh_tb_top.u_host_mem.read_latency = 100;
    csh_tb_top.u_be.latency = 40;
    stats_begin();

    // Reads keep the host write channel busy with other data
    start_bystander(1, 16, 0, 31);
    wait_cycles(2000);
    identify_checked(1, 0, 0, "Identify controller at a page");
    identify_checked(0, 2, 12'h104, "Identify namespace 2 at offset 104h");
    identify_checked(0, 4, 12'hFFC, "Identify namespace 4 at offset FFCh");
    identify_checked(1, 0, 12'h800, "Identify controller at offset 800h");
    identify_checked(0, 1, 12'h10, "Identify namespace 1 at offset 10h");
    stop_traffic();
    end_test(1'b1);
  endtask

  // ==========================================================================
  // fw_dma_to_buffer
  // ==========================================================================
  task automatic download(input int unsigned length, input int unsigned prp1_offset, input int unsigned list_offset,
                          input bit [14:0] status, input int unsigned error_page, input bit buffer_error,
                          input string what);
    entry_request_t request;
    entry_reply_t   reply;
    int unsigned    logged;
    int unsigned    record;
    bit ok;

    request = io_request(0, ADM_FW_DOWNLOAD, 0, 0, 0, prp1_offset, list_offset);
    request.data_bytes = length;
    request.cdw10 = length / 4 - 1;
    post_entry(request, reply);
    logged = csh_tb_top.u_fw.err_log.size();
    if (error_page != 0) begin
      longint unsigned page;
      page = list_entry_page(reply.uid, error_page - 1);
      csh_tb_top.u_host_mem.add_error(page, page + 4095, RESP_SLVERR, 1'b1, 1'b0);
    end
    if (buffer_error)
      csh_tb_top.u_buf_mem.add_error(BUF_FW_IMAGE, BUF_FW_IMAGE + 32'h0400_0000 - 1, RESP_DECERR, 1'b0, 1'b1);
    csh_tb_top.u_drv.ring(0);
    csh_tb_top.u_drv.wait_done(reply.uid, 200000, ok);
    if (!ok) return;
    expect_status(reply.uid, status, what);
    csh_tb_top.u_host_mem.clear_errors();
    csh_tb_top.u_buf_mem.clear_errors();

    record = csh_tb_top.u_fw.downloads.size();
    foreach (csh_tb_top.u_fw.downloads[i])
      if (csh_tb_top.u_fw.downloads[i].cid == csh_tb_top.u_drv.results[reply.uid].cid) record = i;
    if (record == csh_tb_top.u_fw.downloads.size()) begin
      tb_error($sformatf("%s: firmware has no record of the download", what));
      return;
    end
    if (csh_tb_top.u_fw.downloads[record].requests != (length + 4095) / 4096)
      tb_error($sformatf("%s: %0d DMA requests", what, csh_tb_top.u_fw.downloads[record].requests));

    // The buffer holds the host bytes, or the error reached firmware
    if (status == ST_SUCCESS) begin
      int unsigned bad;
      bad = 0;
      for (int unsigned i = 0; i < length; i++) begin
        bit [7:0] got;
        got = csh_tb_top.u_buf_mem.read_byte(csh_tb_top.u_fw.downloads[record].buffer + i);
        if (got != host_pattern(reply.uid, i)) begin
          if (bad < 4) tb_error($sformatf("%s: buffer byte %0d is %h, host byte %h", what, i, got,
                                          host_pattern(reply.uid, i)));
          bad++;
        end
      end
      tb_info($sformatf("%s: %0d bytes checked in the buffer, %0d wrong", what, length, bad));
    end else begin
      bit [2:0] kind;
      kind = buffer_error ? CSH_APB_ERR_BUF_WRITE : CSH_APB_ERR_DATA_READ;
      wait_cycles(2000);
      if (csh_tb_top.u_fw.err_log.size() == logged)
        tb_error($sformatf("%s: firmware saw no XFER_ERR", what));
      else if (csh_tb_top.u_fw.err_log[logged].info[2:0] != kind ||
               csh_tb_top.u_fw.err_log[logged].info[4] != buffer_error ||
               csh_tb_top.u_fw.err_log[logged].info[15:8] != 8'(csh_tb_top.u_fw.downloads[record].ctx))
        tb_error($sformatf("%s: ERR_INFO %h, expected kind %0d for ctx %0d", what,
                           csh_tb_top.u_fw.err_log[logged].info, kind, csh_tb_top.u_fw.downloads[record].ctx));
    end
  endtask

  task automatic test_fw_dma_to_buffer();
    start_pairs(1, 30);
    csh_tb_top.u_host_mem.read_latency = 120;
    csh_tb_top.u_host_mem.read_jitter = 80;
    csh_tb_top.u_be.latency = 40;
    stats_begin();

    start_bystander(1, 16, 50, 15);
    download(4096, 0, 0, ST_SUCCESS, 0, 1'b0, "4 KiB image at a page");
    download(12296, 12'h204, 0, ST_SUCCESS, 0, 1'b0, "12 KiB plus 8 bytes at offset 204h");
    download(512, 12'hFFC, 0, ST_SUCCESS, 0, 1'b0, "512 bytes across a page at offset FFCh");
    download(65536, 0, 12'h7F8, ST_SUCCESS, 0, 1'b0, "64 KiB over a list at 7F8h");
    download(262144, 12'h10, 12'hE08, ST_SUCCESS, 0, 1'b0, "256 KiB over a chained list");
    download(16384, 0, 0, ST_DATA_XFER_ERROR, 2, 1'b0, "16 KiB with SLVERR on its third page");
    download(8192, 0, 0, ST_INTERNAL_ERROR, 0, 1'b1, "8 KiB with DECERR on the buffer");
    download(4096, 12'h40, 0, ST_SUCCESS, 0, 1'b0, "4 KiB after the errors");
    stop_traffic();
    end_test(1'b1);
  endtask

  // ==========================================================================
  // dr05_chunk_error_after_pass
  // ==========================================================================
  task automatic late_read_error(input int unsigned nsid, input longint unsigned slba, input int unsigned nlb,
                                 input int unsigned chunk, input bit [11:0] low, input bit [11:0] high,
                                 input bit [1:0] resp, input string what);
    entry_request_t  request;
    entry_reply_t    reply;
    longint unsigned page;
    longint unsigned slot_at;
    longint unsigned error_at;
    int unsigned     errors_before;
    int unsigned     ctx;
    int unsigned     lbas;
    bit              returned;

    request = io_request(1, OPC_WRITE, nsid, slba, nlb, 0, 0);
    post_failing(request, ST_DATA_XFER_ERROR, reply);
    page = list_entry_page(reply.uid, chunk - 1);
    csh_tb_top.u_host_mem.add_error(page + low, page + high, resp, 1'b1, 1'b0);
    csh_tb_top.u_host_mem.add_delay(page + low, page + high, 4000);
    errors_before = read_errors.size();
    ring_and_check(1, reply.uid, 200000, ST_DATA_XFER_ERROR, what);
    csh_tb_top.u_host_mem.clear_errors();
    csh_tb_top.u_host_mem.clear_delays();

    // The slot of the chunk was taken long before its failing beat came back
    ctx = ctx_of(reply.uid);
    slot_at = 0;
    foreach (slots_taken[i])
      if (slots_taken[i].ctx == ctx && slots_taken[i].chunk == chunk &&
          slots_taken[i].at >= csh_tb_top.u_ref.commands[reply.uid].submit_cycle)
        slot_at = slots_taken[i].at;
    error_at = (read_errors.size() > errors_before) ? read_errors[errors_before].at : 0;
    if (slot_at == 0 || error_at == 0 || error_at < slot_at + 1000)
      tb_error($sformatf("%s: slot taken at %0d, failing beat at %0d, the case is not reached", what, slot_at, error_at));
    tb_info($sformatf("%s: chunk %0d slot taken at %0d, failing beat at %0d", what, chunk, slot_at, error_at));

    // The chunk comes back after the failure, flagged
    returned = 1'b0;
    foreach (chunks_back[i]) begin
      if (chunks_back[i].ctx == ctx && chunks_back[i].chunk == chunk && chunks_back[i].at >= slot_at) begin
        returned = 1'b1;
        if (!chunks_back[i].err || chunks_back[i].at < error_at)
          tb_error($sformatf("%s: chunk %0d returned at %0d with be_chunk_err %0d, its read failed at %0d", what, chunk,
                             chunks_back[i].at, chunks_back[i].err, error_at));
      end
    end
    if (!returned) tb_error($sformatf("%s: chunk %0d never returned", what, chunk));
    lbas = CHUNK_BYTES >> csh_tb_top.u_ref.ns_shift[nsid];
    expect_flash_untouched(nsid, slba + 64'(chunk * lbas), lbas, what);
  endtask

  task automatic test_dr05();
    start_pairs(1, 20);
    csh_tb_top.u_host_mem.read_latency = 60;
    csh_tb_top.u_be.latency = 0;
    csh_tb_top.u_be.shuffle = 1'b0;
    stats_begin();

    // Last burst of chunk 2, first burst of chunk 5, both returning 4000 cycles late
    late_read_error(2, 64'h3_D000, 7, 2, 12'hE00, 12'hFFF, RESP_SLVERR, "late SLVERR on the last burst of chunk 2");
    late_read_error(1, 64'hB_0000, 63, 5, 12'h000, 12'h1FF, RESP_DECERR, "late DECERR on the first burst of chunk 5");

    io_and_wait(1, OPC_WRITE, 2, 64'h3_D000, 7, 0, 0, "write again without the error");
    io_and_wait(1, OPC_READ, 2, 64'h3_D000, 7, 0, 0, "read back");
    end_test(1'b1);
  endtask

  // ==========================================================================
  // dr07_delete_sq_fetch_race
  // ==========================================================================
  localparam int unsigned RACE_SQ_SIZE = 32;

  task automatic create_sq_direct(input int unsigned qid, input int unsigned cqid, input bit [15:0] first_cid);
    longint unsigned base;
    bit [1:0] result;
    base = csh_tb_top.u_drv.alloc_queue_pages(RACE_SQ_SIZE * 64);
    queue_primitive(CSH_APB_QOP_CREATE_SQ, qid, base, RACE_SQ_SIZE - 1, 32'(cqid) << CSH_APB_QOP_CQID_LSB, 100000,
                    result);
    if (result != CSH_APB_QOP_OK) tb_error($sformatf("CREATE_SQ %0d returned %0d", qid, result));
    csh_tb_top.u_drv.sqs[qid].valid = 1'b1;
    csh_tb_top.u_drv.sqs[qid].base = base;
    csh_tb_top.u_drv.sqs[qid].size = RACE_SQ_SIZE;
    csh_tb_top.u_drv.sqs[qid].tail = 0;
    csh_tb_top.u_drv.sqs[qid].rung_tail = 0;
    csh_tb_top.u_drv.sqs[qid].head = 0;
    csh_tb_top.u_drv.sqs[qid].cqid = cqid;
    csh_tb_top.u_drv.sqs[qid].next_cid = first_cid;
    csh_tb_top.u_ref.add_sq(qid, base, RACE_SQ_SIZE, cqid);
    sq_low = base;
    sq_high = base + RACE_SQ_SIZE * 64;
  endtask

  task automatic delete_race(input int offset, input int unsigned index);
    longint unsigned guarded[$];
    longint unsigned sq_page;
    longint unsigned cq_page;
    longint unsigned start;
    longint unsigned fetch_at;
    longint unsigned go_at;
    longint unsigned done_at;
    int unsigned     go_ticket;
    int unsigned     db_ticket;
    int unsigned     tail;
    int unsigned     uid;
    bit [31:0]       value;
    bit [31:0]       status;
    string           what;

    what = $sformatf("dr07 race %0d, doorbell %0d cycles after GO", index, offset);
    create_sq_direct(1, 1, 16'(16'h1000 + index * 16'h0100));
    sq_page = sq_low >> 12;
    cq_page = csh_tb_top.u_drv.cqs[1].base >> 12;
    csh_tb_top.u_host_mem.read_latency = 150 + $urandom % 150;

    // A fetch of six entries in flight
    sq_last_ar = 0;
    for (int n = 0; n < 6; n++) begin
      submit(1, OPC_READ, 2, 64'(index) * 64 + 64'(n) * 8, n % 4, 0, 0, uid);
    end
    csh_tb_top.u_drv.ring(1);
    start = cycle;
    while (sq_last_ar == 0 && cycle - start < 5000) @(posedge csh_tb_top.clk);
    if (sq_last_ar == 0) tb_error($sformatf("%s: no fetch of SQ 1", what));
    fetch_at = sq_last_ar;
    wait_cycles($urandom % 80);

    // Four more entries behind a doorbell timed against the DELETE_SQ GO
    for (int n = 0; n < 4; n++) begin
      submit(1, OPC_READ, 2, 64'(index) * 64 + 64'h30 + 64'(n) * 8, 0, 0, 0, uid);
    end
    tail = csh_tb_top.u_drv.sqs[1].tail;
    csh_tb_top.u_drv.sqs[1].rung_tail = tail;
    csh_tb_top.u_ref.sq_doorbell(1, tail);
    csh_tb_top.u_ref.allow_implicit_sq(1);
    clear_event(CSH_APB_EVT_DB_ERR);
    if (offset < 0) begin
      db_ticket = csh_tb_top.u_axil.post(1'b1, sq_tail_doorbell(1), tail);
      wait_cycles(-offset);
      go_ticket = csh_tb_top.u_apb.post(1'b1, CSH_APB_QOP_CTRL,
                                        (32'(CSH_APB_QOP_DELETE_SQ) << CSH_APB_QOP_OP_LSB) |
                                        (32'd1 << CSH_APB_QOP_QID_LSB) | (32'h1 << CSH_APB_QOP_GO_LSB));
    end else begin
      go_ticket = csh_tb_top.u_apb.post(1'b1, CSH_APB_QOP_CTRL,
                                        (32'(CSH_APB_QOP_DELETE_SQ) << CSH_APB_QOP_OP_LSB) |
                                        (32'd1 << CSH_APB_QOP_QID_LSB) | (32'h1 << CSH_APB_QOP_GO_LSB));
      wait_cycles(offset);
      db_ticket = csh_tb_top.u_axil.post(1'b1, sq_tail_doorbell(1), tail);
    end
    while (!csh_tb_top.u_apb.port.done(go_ticket) || !csh_tb_top.u_axil.port.done(db_ticket))
      @(posedge csh_tb_top.clk);
    csh_tb_top.u_apb.port.resp_data.delete(go_ticket);
    csh_tb_top.u_apb.port.resp_code.delete(go_ticket);
    csh_tb_top.u_axil.port.resp_data.delete(db_ticket);
    csh_tb_top.u_axil.port.resp_code.delete(db_ticket);
    go_at = csh_tb_top.u_corner_tests.qop_go_cycle;

    // The deletion ends once the fetch is back
    start = cycle;
    do csh_tb_top.u_apb.read(CSH_APB_QOP_STATUS, status);
    while (status[CSH_APB_QOP_BUSY_LSB] && cycle - start < 100000);
    done_at = cycle;
    if (status[CSH_APB_QOP_BUSY_LSB]) tb_error($sformatf("%s: DELETE_SQ still busy", what));
    if (status[CSH_APB_QOP_RESULT_LSB+:CSH_APB_QOP_RESULT_W] != CSH_APB_QOP_OK)
      tb_error($sformatf("%s: DELETE_SQ result %0d", what, status[CSH_APB_QOP_RESULT_LSB+:CSH_APB_QOP_RESULT_W]));
    clear_event(CSH_APB_EVT_QOP_DONE);
    if (sq_reads_open() != 0 || sq_last_rlast > done_at)
      tb_error($sformatf("%s: deletion ended at %0d with %0d SQ reads open, last RLAST at %0d", what, done_at,
                         sq_reads_open(), sq_last_rlast));

    // A fetch picked just before the primitive was taken may still issue its
    // read a few cycles later. 32 cycles bounds that.
    if (sq_last_ar > go_at + 32)
      tb_error($sformatf("%s: SQ read at %0d, after the DELETE_SQ GO at %0d", what, sq_last_ar, go_at));
    csh_tb_top.u_apb.read(CSH_APB_EVT_STATUS, value);
    if (value[CSH_APB_EVT_DB_ERR])
      tb_error($sformatf("%s: the racing tail doorbell raised DB_ERR", what));
    tb_info($sformatf("%s: fetch at %0d, GO at %0d, deletion ended by %0d, last SQ read at %0d", what, fetch_at, go_at,
                      done_at, sq_last_ar));

    // After the deletion a tail doorbell fails with ABSENT
    csh_tb_top.u_axil.write(sq_tail_doorbell(1), (tail + 1) % RACE_SQ_SIZE);
    wait_event_bit(CSH_APB_EVT_DB_ERR, 2000, what);
    csh_tb_top.u_apb.read(CSH_APB_DBERR_INFO, value);
    if (value[CSH_APB_DBERR_QID_LSB+:CSH_APB_DBERR_QID_W] != 1 || !value[CSH_APB_DBERR_SQ_LSB] ||
        value[CSH_APB_DBERR_REASON_LSB+:CSH_APB_DBERR_REASON_W] != CSH_APB_DBERR_ABSENT)
      tb_error($sformatf("%s: DBERR_INFO %h after the deletion, expected SQ 1 ABSENT", what, value));
    csh_tb_top.u_apb.read(CSH_APB_DBERR_VALUE, value);
    if (value != (tail + 1) % RACE_SQ_SIZE) tb_error($sformatf("%s: DBERR_VALUE %h", what, value));
    clear_event(CSH_APB_EVT_DB_ERR);

    // No host access for the SQ after the deletion ended
    csh_tb_top.u_corner_tests.open_pages(1, guarded);
    guarded.push_back(sq_page);
    guarded.push_back(cq_page);
    csh_tb_top.u_corner_tests.forget_open(1);
    csh_tb_top.u_drv.sqs[1].valid = 1'b0;
    csh_tb_top.u_ref.remove_sq(1);
    wait_cycles(1500);
    foreach (guarded[i]) begin
      if (csh_tb_top.u_corner_tests.page_last_access.exists(guarded[i]) &&
          csh_tb_top.u_corner_tests.page_last_access[guarded[i]] > done_at)
        tb_error($sformatf("%s: host access to page %h at %0d, after the deletion ended at %0d", what, guarded[i] << 12,
                           csh_tb_top.u_corner_tests.page_last_access[guarded[i]], done_at));
    end
    sq_low = 0;
    sq_high = 0;
  endtask

  task automatic test_dr07();
    bit [14:0] status;
    int unsigned index;
    int unsigned uid;
    int unsigned uids[$];

    start_test(16);
    csh_tb_top.u_drv.program_vector(1, 1'b0);
    create_cq(1, 64, 1, 1'b1, status);
    if (status != ST_SUCCESS) tb_error($sformatf("dr07: Create I/O CQ failed with %s", status_name(status)));
    backpressure(20);
    // Register masters run without gaps, so the offset between the two writes holds
    csh_tb_top.u_axil.resp_gap_pct = 0;
    csh_tb_top.u_be.latency = 30;
    csh_tb_top.u_be.latency_jitter = 100;
    stats_begin();

    // Queue primitives come from the test from here on
    csh_tb_top.u_fw.stop();
    index = 0;
    for (int offset = -12; offset <= 12; offset++) begin
      delete_race(offset, index);
      index++;
    end

    // The SQ created again works, with none of the old commands completing on it
    create_sq_direct(1, 1, 16'h7000);
    for (int n = 0; n < 20; n++) begin
      submit(1, OPC_READ, 2, 64'h1000 + 64'(n) * 8, n % 8, 0, 0, uid);
      uids.push_back(uid);
      if (n % 5 == 4) csh_tb_top.u_drv.ring(1);
    end
    wait_all(uids, 100000, ST_SUCCESS, "read on the re-created SQ");
    sq_low = 0;
    sq_high = 0;
    restart_firmware();
    end_test(1'b1);
  endtask

  // ==========================================================================
  // dr16_stale_response
  // ==========================================================================
  task automatic system_reset();
    csh_tb_top.begin_reset();
    csh_tb_top.u_ref.reset_state();
    wait_cycles(10);
    csh_tb_top.end_reset();
  endtask

  // Each stale transfer is injected right after a reset of the whole system
  // with the simulator's error limit raised, so the checker's failure is
  // counted instead of stopping the run. The count is cleared and the limit
  // restored before the next reset ends.
  task automatic stale_case(input int kind, input string what);
    int count_before;
    int flagged;
    longint unsigned taken_before;
    longint unsigned start;
    bit taken;

    system_reset();
    count_before = csh_tb_error_count();
    if (count_before != 0) tb_error($sformatf("dr16: the simulator counts %0d errors before the injection", count_before));
    csh_tb_error_limit(1000);
    csh_tb_top.u_corner_tests.stale_expected = 1'b1;
    tb_info($sformatf("dr16: injecting a stale %s, a bound checker is expected to flag it", what));
    case (kind)
      0: begin
        taken_before = host_b_taken;
        csh_tb_top.u_host_mem.inject_stale_b();
      end
      1: begin
        taken_before = host_r_taken;
        csh_tb_top.u_host_mem.inject_stale_r(7);
      end
      default: begin
        taken_before = done_taken;
        csh_tb_top.u_be.inject_stale_done(5);
      end
    endcase
    start = cycle;
    do begin
      @(posedge csh_tb_top.clk);
      taken = (kind == 0) ? host_b_taken != taken_before :
              (kind == 1) ? host_r_taken != taken_before : done_taken != taken_before;
    end while (!taken && cycle - start < 1000);
    wait_cycles(8);
    flagged = csh_tb_error_count() - count_before;

    csh_tb_top.begin_reset();
    csh_tb_error_clear();
    csh_tb_error_limit(1);
    csh_tb_top.u_corner_tests.stale_expected = 1'b0;
    csh_tb_top.u_ref.reset_state();
    wait_cycles(10);
    csh_tb_top.end_reset();

    // A port that keeps its ready low with nothing outstanding takes no stale transfer
    if (!taken) tb_info($sformatf("dr16: the stale %s was not taken within 1000 cycles", what));
    else if (flagged == 0) tb_error($sformatf("dr16: no bound checker flagged the stale %s", what));
    else tb_info($sformatf("dr16: the stale %s was flagged by %0d assertion failures", what, flagged));
    if (!taken && flagged != 0)
      tb_error($sformatf("dr16: %0d assertion failures with the stale %s not taken", flagged, what));
  endtask

  task automatic test_dr16();
    csh_ref_model ref_model;

    start_pairs(1, 20);
    csh_tb_top.u_host_mem.read_latency = 200;
    csh_tb_top.u_be.latency = 100;
    stats_begin();

    start_bystander(1, 24, 50, 31);
    wait_cycles(5000);
    traffic_halt = 1'b1;
    stop_threads();
    traffic_halt = 1'b0;
    ref_model = csh_tb_top.u_ref;
    foreach (ref_model.commands[uid])
      if (!ref_model.commands[uid].completed && ref_model.commands[uid].opcode == OPC_WRITE &&
          ref_model.commands[uid].to_backend)
        ref_model.mark_flash_unknown(uid);

    stale_case(0, "host B response");
    stale_case(1, "host R beat");
    stale_case(2, "be_done");

    // The system comes back and moves data both ways
    setup(REQ_RESTART, 16);
    make_pair(1, 64, 0);
    traffic(1, 40, 12, 50, 31);
    end_test(1'b1);
  endtask

  // ==========================================================================
  // be_done_short_success
  // ==========================================================================
  // The back end reports success after only the first slots of the command
  task automatic short_io(input int unsigned qid, input bit [7:0] opcode, input int unsigned nsid,
                          input longint unsigned slba, input int unsigned nlb, input int prp1_offset,
                          input int unsigned slots, input string name, output int unsigned uid);
    submit(qid, opcode, nsid, slba, nlb, prp1_offset, 0, uid);
    csh_tb_top.u_be.inject_short_done[(qid << 16) | csh_tb_top.u_ref.commands[uid].cid] = slots;
    track(uid, ST_INTERNAL_ERROR, name);
  endtask

  // The done of a short command reported exactly the slots it was given
  task automatic expect_short_done(input int unsigned uids[$], input int unsigned slots[$], input string what);
    foreach (uids[i]) begin
      int unsigned taken;
      taken = 0;
      foreach (slots_taken[s])
        if (slots_taken[s].ctx == ctx_of(uids[i]) && slots_taken[s].at >= csh_tb_top.u_ref.commands[uids[i]].submit_cycle &&
            slots_taken[s].at <= csh_tb_top.u_ref.commands[uids[i]].complete_cycle)
          taken++;
      if (!csh_tb_top.u_ref.commands[uids[i]].done_seen || csh_tb_top.u_ref.commands[uids[i]].done_slots != slots[i] ||
          taken != slots[i])
        tb_error($sformatf("%s: short command %0d had done %0d with %0d slots and %0d slots taken, expected %0d",
                           what, i, csh_tb_top.u_ref.commands[uids[i]].done_seen,
                           csh_tb_top.u_ref.commands[uids[i]].done_slots, taken, slots[i]));
    end
    tb_info($sformatf("%s: %0d short commands ended after their own slots", what, uids.size()));
  endtask

  // Short Reads and Writes of both formats among clean commands on SQs 1 and 2
  task automatic short_round(input int unsigned round, output int unsigned uids[$], output int unsigned slots[$]);
    longint unsigned base;
    int unsigned offset;
    int unsigned uid;

    base = 64'h3_C000 + 64'(round) * 64'h100;
    offset = round ? 12'h204 : 0;
    uids.delete();
    slots.delete();

    tracked_io(1, OPC_WRITE, 2, base, 7, offset, 0, ST_SUCCESS, $sformatf("round %0d clean write of 32 KiB", round));
    short_io(1, OPC_READ, 2, 64'h4000 + 64'(round) * 64'h40, 3, 0, 1, $sformatf("round %0d read cut to 1 of 4", round),
             uid);
    uids.push_back(uid);
    slots.push_back(1);
    short_io(2, OPC_WRITE, 2, base + 64'h10, 3, offset, 1, $sformatf("round %0d write cut to 1 of 4", round), uid);
    uids.push_back(uid);
    slots.push_back(1);
    tracked_io(2, OPC_READ, 2, 64'h4400 + 64'(round) * 64'h40, 15, offset, 0, ST_SUCCESS,
               $sformatf("round %0d clean read of 64 KiB", round));
    ring_pair(1, 2);

    short_io(1, OPC_READ, 1, 64'h2_0000 + 64'(round) * 64'h100, 31, 12'h10, 0,
             $sformatf("round %0d read of 512 B LBAs cut to 0 of 4", round), uid);
    uids.push_back(uid);
    slots.push_back(0);
    short_io(2, OPC_WRITE, 1, 64'h2_1000 + 64'(round) * 64'h100, 31, offset, 0,
             $sformatf("round %0d write of 512 B LBAs cut to 0 of 4", round), uid);
    uids.push_back(uid);
    slots.push_back(0);
    tracked_flush(1, 2, ST_SUCCESS, $sformatf("round %0d flush", round), uid);
    short_io(2, OPC_READ, 2, 64'h4800 + 64'(round) * 64'h40, 7, 0, 7, $sformatf("round %0d read cut to 7 of 8", round),
             uid);
    uids.push_back(uid);
    slots.push_back(7);
    tracked_io(1, OPC_WRITE, 2, base + 64'h20, 0, 0, 0, ST_SUCCESS, $sformatf("round %0d clean write of 4 KiB", round));
    tracked_io(2, OPC_READ, 1, 64'h2_0000 + 64'(round) * 64'h100, 31, 0, 0, ST_SUCCESS,
               $sformatf("round %0d clean read of 512 B LBAs", round));
    ring_pair(1, 2);
    wait_tracked();
  endtask

  // A short done that follows an error recorded from chunk 0 keeps that error
  task automatic short_after_error(input bit [7:0] opcode, input longint unsigned slba, input bit [14:0] status,
                                   input string what);
    entry_request_t  request;
    entry_reply_t    reply;
    longint unsigned page;
    longint unsigned start;
    int unsigned     key;
    bit              back;

    csh_tb_top.u_be.hold_done = 1'b1;
    request = io_request(1, opcode, 2, slba, 3, 0, 0);
    post_failing(request, status, reply);
    key = (1 << 16) | csh_tb_top.u_ref.commands[reply.uid].cid;
    csh_tb_top.u_be.inject_short_done[key] = 1;
    page = reply.prp1 & ~64'hFFF;
    if (opcode == OPC_WRITE) csh_tb_top.u_host_mem.add_error(page, page + 4095, RESP_SLVERR, 1'b1, 1'b0);
    else csh_tb_top.u_be.inject_slot_err[key] = 0;
    csh_tb_top.u_drv.ring(1);

    // The done is let go once chunk 0 is back with its error
    start = cycle;
    back = 1'b0;
    while (!back && cycle - start < 40000) begin
      @(posedge csh_tb_top.clk);
      if (csh_tb_top.u_ref.commands[reply.uid].be_seen)
        foreach (chunks_back[i])
          if (chunks_back[i].ctx == ctx_of(reply.uid) && chunks_back[i].chunk == 0 && chunks_back[i].err &&
              chunks_back[i].at >= csh_tb_top.u_ref.commands[reply.uid].submit_cycle)
            back = 1'b1;
    end
    if (!back) tb_error($sformatf("%s: chunk 0 not back with be_chunk_err, the case is not reached", what));
    csh_tb_top.u_be.hold_done = 1'b0;
    wait_status(reply.uid, 40000, status, what);
    if (!csh_tb_top.u_ref.commands[reply.uid].done_seen || csh_tb_top.u_ref.commands[reply.uid].done_slots != 1)
      tb_error($sformatf("%s: done with %0d slots, expected 1", what, csh_tb_top.u_ref.commands[reply.uid].done_slots));
    clear_injected();
  endtask

  // With be_done held, the I/O commands in flight reach exactly the I/O limit
  task automatic fill_io_contexts(input string what);
    int unsigned     uids[$];
    int unsigned     uid;
    int unsigned     reached;
    int unsigned     last;
    longint unsigned start;
    longint unsigned still_since;

    csh_tb_top.u_be.hold_done = 1'b1;
    for (int n = 0; n < 4 * 63; n++) begin
      submit(1 + n % 4, OPC_READ, 2, 64'(n) * 8, 0, 0, 0, uid);
      uids.push_back(uid);
    end
    for (int unsigned qid = 1; qid <= 4; qid++) csh_tb_top.u_drv.ring(qid);

    start = cycle;
    still_since = cycle;
    last = 0;
    while (cycle - still_since < 3000 && cycle - start < 100000) begin
      wait_cycles(100);
      reached = 0;
      foreach (uids[i]) if (csh_tb_top.u_ref.commands[uids[i]].be_seen) reached++;
      if (reached != last) begin
        last = reached;
        still_since = cycle;
      end
    end
    if (reached != NUM_CTX - ADMIN_RESERVE)
      tb_error($sformatf("%s: %0d of %0d Reads reached the back end with every done held, expected %0d", what, reached,
                         uids.size(), NUM_CTX - ADMIN_RESERVE));
    else tb_info($sformatf("%s: %0d Reads held at the back end", what, reached));
    csh_tb_top.u_be.hold_done = 1'b0;
    wait_all(uids, 200000, ST_SUCCESS, what);
  endtask

  task automatic test_be_done_short_success();
    int unsigned uids[$];
    int unsigned slots[$];

    start_pairs(4, 20);
    csh_tb_top.u_host_mem.read_latency = 80;
    csh_tb_top.u_host_mem.read_jitter = 40;
    csh_tb_top.u_be.latency = 60;
    csh_tb_top.u_be.latency_jitter = 60;
    stats_begin();

    for (int unsigned round = 0; round < 2; round++) begin
      short_round(round, uids, slots);
      expect_short_done(uids, slots, $sformatf("be_done_short_success round %0d", round));
    end

    // An error recorded earlier is kept
    short_after_error(OPC_WRITE, 64'h3_C800, ST_DATA_XFER_ERROR, "short write after SLVERR on chunk 0");
    short_after_error(OPC_READ, 64'h4C00, ST_UNRECOVERED, "short read after be_slot_err on chunk 0");

    // The clean Writes read back, and no context is lost
    for (int unsigned round = 0; round < 2; round++) begin
      io_and_wait(1, OPC_READ, 2, 64'h3_C000 + 64'(round) * 64'h100, 7, 0, 0, "read back a clean write");
      io_and_wait(2, OPC_READ, 2, 64'h3_C020 + 64'(round) * 64'h100, 0, 0, 0, "read back a clean write of 4 KiB");
    end
    fill_io_contexts("be_done_short_success context fill");
    end_test(1'b1);
  endtask

  // ==========================================================================
  // abort_slot_after_error
  // ==========================================================================
  localparam int unsigned ABORT_TEST_SLOT = 3;
  localparam int unsigned ABORT_ARM_DELAY = 8;
  localparam int unsigned ABORT_MARK_WAIT = 24;

  task automatic wait_slot_taken(input int unsigned ctx, input int unsigned chunk, input longint unsigned since,
                                 input string what, output longint unsigned at);
    longint unsigned start;
    start = cycle;
    at = 0;
    while (at == 0 && cycle - start < 40000) begin
      @(posedge csh_tb_top.clk);
      foreach (slots_taken[i])
        if (slots_taken[i].ctx == ctx && slots_taken[i].chunk == chunk && slots_taken[i].at >= since)
          at = slots_taken[i].at;
    end
    if (at == 0) tb_error($sformatf("%s: the slot of chunk %0d was never taken", what, chunk));
  endtask

  task automatic wait_chunk_back(input int unsigned ctx, input int unsigned chunk, input longint unsigned since,
                                 input string what, output longint unsigned at, output bit err);
    longint unsigned start;
    start = cycle;
    at = 0;
    err = 1'b0;
    while (at == 0 && cycle - start < 40000) begin
      @(posedge csh_tb_top.clk);
      foreach (chunks_back[i])
        if (chunks_back[i].ctx == ctx && chunks_back[i].chunk == chunk && chunks_back[i].at >= since) begin
          at = chunks_back[i].at;
          err = chunks_back[i].err;
        end
    end
    if (at == 0) tb_error($sformatf("%s: chunk %0d was never returned", what, chunk));
  endtask

  function automatic bit [2:0] slot_state(bit [31:0] value);
    return value[CSH_APB_ABT_STATE_LSB+:CSH_APB_ABT_STATE_W];
  endfunction

  // Chunk 0 is moved alone and, with with_error, fails on the host. The slot
  // is armed after that chunk is back, and the slot of chunk 1 is held past
  // the arm delay, so that slot is the checkpoint that marks the command.
  task automatic abort_after_error(input bit [7:0] opcode, input bit with_error, input longint unsigned slba,
                                   input string what);
    entry_request_t  request;
    entry_reply_t    reply;
    longint unsigned page;
    longint unsigned start;
    longint unsigned slot0_at;
    longint unsigned back0_at;
    longint unsigned arm_at;
    longint unsigned slot1_at;
    bit [14:0]       status;
    bit [2:0]        final_state;
    bit [11:0]       base;
    bit [31:0]       value;
    int unsigned     ctx;
    int unsigned     early;
    int unsigned     wrong;
    bit              err0;

    status = with_error ? ST_DATA_XFER_ERROR : ST_ABORT_REQUESTED;
    final_state = with_error ? CSH_APB_ABT_COMPLETED : CSH_APB_ABT_ABORTED;
    base = CSH_APB_ABT_BASE + 12'(CSH_APB_ABT_STRIDE * ABORT_TEST_SLOT);

    csh_tb_top.u_be.slot_limit = 1;
    request = io_request(1, opcode, 2, slba, 3, 0, 0);
    post_failing(request, status, reply);
    page = reply.prp1 & ~64'hFFF;
    if (with_error)
      csh_tb_top.u_host_mem.add_error(page, page + 4095, RESP_SLVERR, opcode == OPC_WRITE, opcode == OPC_READ);
    csh_tb_top.u_drv.ring(1);

    // Chunk 0 alone, then no slot until the test lets one go
    start = cycle;
    while (!csh_tb_top.u_ref.commands[reply.uid].be_seen && cycle - start < 20000) @(posedge csh_tb_top.clk);
    if (!csh_tb_top.u_ref.commands[reply.uid].be_seen) begin
      tb_error($sformatf("%s: no descriptor", what));
      return;
    end
    ctx = ctx_of(reply.uid);
    wait_slot_taken(ctx, 0, csh_tb_top.u_ref.commands[reply.uid].submit_cycle, what, slot0_at);
    csh_tb_top.u_be.slot_limit = 0;
    wait_chunk_back(ctx, 0, slot0_at, what, back0_at, err0);
    if (err0 != with_error)
      tb_error($sformatf("%s: chunk 0 back at %0d with be_chunk_err %0d, expected %0d", what, back0_at, err0,
                         with_error));

    // Armed with a number one after the command's own
    csh_tb_top.u_apb.write(base + CSH_APB_ABT_ID, (32'd1 << CSH_APB_ABT_SQID_LSB) |
                                                  (32'(csh_tb_top.u_ref.commands[reply.uid].cid) << CSH_APB_ABT_CID_LSB));
    csh_tb_top.u_apb.write(base + CSH_APB_ABT_SEQ, 32'(csh_tb_top.u_ref.commands[reply.uid].be_seq + 16'd1));
    csh_tb_top.u_apb.write(base + CSH_APB_ABT_CTRL, 32'h1 << CSH_APB_ABT_ARM_LSB);
    arm_at = cycle;
    csh_tb_top.u_apb.read(base + CSH_APB_ABT_STATE, value);
    if (slot_state(value) != CSH_APB_ABT_ARMED)
      tb_error($sformatf("%s: slot state %0d after ARM with no checkpoint passed, expected ARMED", what,
                         slot_state(value)));

    // The slot of chunk 1 comes past the arm delay
    wait_cycles(2 * ABORT_ARM_DELAY);
    csh_tb_top.u_be.slot_limit = 1;
    wait_slot_taken(ctx, 1, arm_at, what, slot1_at);
    csh_tb_top.u_be.slot_limit = 0;
    while (cycle < slot1_at + ABORT_MARK_WAIT) @(posedge csh_tb_top.clk);
    csh_tb_top.u_apb.read(base + CSH_APB_ABT_STATE, value);
    early = 0;
    foreach (slots_taken[i]) if (slots_taken[i].ctx == ctx && slots_taken[i].at > slot1_at) early++;
    if (early != 0 || csh_tb_top.u_ref.commands[reply.uid].done_seen || slot1_at < arm_at + ABORT_ARM_DELAY)
      tb_error($sformatf("%s: ARM at %0d, chunk 1 slot at %0d, %0d later slots, done %0d, the case is not reached",
                         what, arm_at, slot1_at, early, csh_tb_top.u_ref.commands[reply.uid].done_seen));
    if (slot_state(value) != final_state)
      tb_error($sformatf("%s: slot state %0d %0d cycles after the chunk 1 slot that marks the command, expected %0d",
                         what, slot_state(value), cycle - slot1_at, final_state));
    tb_info($sformatf("%s: chunk 0 back at %0d (be_chunk_err %0d), ARM at %0d, chunk 1 slot at %0d, slot state %0d",
                      what, back0_at, err0, arm_at, slot1_at, slot_state(value)));

    // The rest of the command, with the slot state watched until its CQ entry
    csh_tb_top.u_be.slot_limit = BUF_SLOTS;
    start = cycle;
    wrong = 0;
    while (!csh_tb_top.u_ref.is_complete(reply.uid) && cycle - start < 40000) begin
      csh_tb_top.u_apb.read(base + CSH_APB_ABT_STATE, value);
      if (slot_state(value) != final_state) begin
        if (wrong == 0)
          tb_error($sformatf("%s: slot state %0d at %0d before the CQ entry, expected %0d", what, slot_state(value),
                             cycle, final_state));
        wrong++;
      end
      wait_cycles(10);
    end
    wait_status(reply.uid, 40000, status, what);
    csh_tb_top.u_apb.read(base + CSH_APB_ABT_STATE, value);
    if (slot_state(value) != final_state)
      tb_error($sformatf("%s: slot state %0d after the CQ entry, expected %0d", what, slot_state(value), final_state));
    csh_tb_top.u_apb.write(base + CSH_APB_ABT_CTRL, 32'h1 << CSH_APB_ABT_DISARM_LSB);
    csh_tb_top.u_apb.read(base + CSH_APB_ABT_STATE, value);
    if (slot_state(value) != CSH_APB_ABT_IDLE)
      tb_error($sformatf("%s: slot state %0d after DISARM", what, slot_state(value)));

    // Chunks behind the error or the mark move nothing
    expect_chunk_err(reply.uid, with_error ? 1 : 2, 3, what);
    if (opcode == OPC_WRITE)
      expect_flash_untouched(2, slba + (with_error ? 0 : 2), with_error ? 4 : 2, what);
    clear_injected();
  endtask

  task automatic test_abort_slot_after_error();
    start_pairs(1, 20);
    csh_tb_top.u_host_mem.read_latency = 80;
    csh_tb_top.u_be.latency = 40;
    csh_tb_top.u_be.shuffle = 1'b0;
    csh_tb_top.u_be.slots_after_abort = 1'b1;
    stats_begin();
    io_and_wait(1, OPC_WRITE, 2, 64'h3_D000, 3, 0, 0, "write before the aborts");

    abort_after_error(OPC_WRITE, 1'b1, 64'h3_D100, "write with SLVERR on chunk 0, then aborted");
    abort_after_error(OPC_WRITE, 1'b0, 64'h3_D200, "write aborted with no error");
    abort_after_error(OPC_READ, 1'b1, 64'h500, "read with SLVERR on chunk 0, then aborted");
    abort_after_error(OPC_READ, 1'b0, 64'h600, "read aborted with no error");

    // The block carries on, also for the CIDs and LBAs of the aborted commands
    csh_tb_top.u_be.slot_limit = BUF_SLOTS;
    csh_tb_top.u_be.shuffle = 1'b1;
    csh_tb_top.u_be.slots_after_abort = 1'b0;
    io_and_wait(1, OPC_WRITE, 2, 64'h3_D100, 3, 0, 0, "write again after the aborts");
    io_and_wait(1, OPC_READ, 2, 64'h3_D100, 3, 0, 0, "read back after the aborts");
    io_and_wait(1, OPC_READ, 2, 64'h3_D000, 3, 0, 0, "read back the first write");
    end_test(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  function automatic bit owns(input string name);
    case (name)
      "cmd_flush_fua",
      "cmd_flush_descriptor",
      "cmd_lba_formats",
      "cmd_mdts_limit",
      "prp_list_offset_chain",
      "prp_entry_offset",
      "prp_list_read_error",
      "host_b_error_read_data",
      "host_b_error_cq_write",
      "buf_read_error",
      "buf_write_error",
      "fw_dma_identify",
      "fw_dma_to_buffer",
      "dr05_chunk_error_after_pass",
      "dr07_delete_sq_fetch_race",
      "dr16_stale_response",
      "be_done_short_success",
      "abort_slot_after_error": return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Each test runs in a process of its own, so its code is built as a separate
  // function rather than one function holding every test
  task automatic run_test(input string name);
    case (name)
      "cmd_flush_fua":               fork test_cmd_flush_fua(); join
      "cmd_flush_descriptor":        fork test_cmd_flush_descriptor(); join
      "cmd_lba_formats":             fork test_cmd_lba_formats(); join
      "cmd_mdts_limit":              fork test_cmd_mdts_limit(); join
      "prp_list_offset_chain":       fork test_prp_list_offset_chain(); join
      "prp_entry_offset":            fork test_prp_entry_offset(); join
      "prp_list_read_error":         fork test_prp_list_read_error(); join
      "host_b_error_read_data":      fork test_host_b_error_read_data(); join
      "host_b_error_cq_write":       fork test_host_b_error_cq_write(); join
      "buf_read_error":              fork test_buf_read_error(); join
      "buf_write_error":             fork test_buf_write_error(); join
      "fw_dma_identify":             fork test_fw_dma_identify(); join
      "fw_dma_to_buffer":            fork test_fw_dma_to_buffer(); join
      "dr05_chunk_error_after_pass": fork test_dr05(); join
      "dr07_delete_sq_fetch_race":   fork test_dr07(); join
      "dr16_stale_response":         fork test_dr16(); join
      "be_done_short_success":       fork test_be_done_short_success(); join
      "abort_slot_after_error":      fork test_abort_slot_after_error(); join
      default: tb_error($sformatf("error test %s has no body", name));
    endcase
  endtask

  initial begin
    string name;
    if ($value$plusargs("TEST=%s", name) && owns(name)) begin
      void'($value$plusargs("SEED=%d", seed));
      void'($urandom(seed));
      fork
        entry_server();
        bystander_process();
        firmware_process();
      join_none
      run_test(name);
    end
  end

endmodule
