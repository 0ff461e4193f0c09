// ============================================================================
// csh_host_driver.sv
// Host NVMe driver tasks over BAR0 and host memory
// ============================================================================

`timescale 1ns / 1ps

module csh_host_driver
  import csh_tb_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // --------------------------------------------------------------------------
  // Host-side queue state
  // --------------------------------------------------------------------------
  typedef struct {
    bit              valid;
    longint unsigned base;
    int unsigned     size;
    int unsigned     tail;
    int unsigned     rung_tail;
    int unsigned     head;
    int unsigned     cqid;
    bit [15:0]       next_cid;
  } sq_t;

  typedef struct {
    bit              valid;
    longint unsigned base;
    int unsigned     size;
    int unsigned     head;
    bit              phase;
    int unsigned     vector;
    bit              ien;
    bit              hold;
    int unsigned     hold_head;
    longint unsigned reaped;
  } cq_t;

  sq_t sqs[NUM_QUEUES];
  cq_t cqs[NUM_QUEUES];

  // --------------------------------------------------------------------------
  // Command bookkeeping
  // --------------------------------------------------------------------------
  typedef struct {
    bit        done;
    bit [14:0] status;
    bit [31:0] dw0;
    int unsigned sqid;
    int unsigned cid;
    longint unsigned submit_cycle;
    longint unsigned done_cycle;
  } result_t;

  result_t         results[int unsigned];
  int unsigned     live_per_sq[NUM_QUEUES];
  int unsigned     live_uid[int unsigned];
  longint unsigned cmd_pages[int unsigned][$];
  longint unsigned free_pages[$];
  longint unsigned next_data_page = HOST_DATA_BASE;
  longint unsigned next_queue_page = HOST_QUEUE_BASE;
  longint unsigned reaped_total;
  int unsigned     generation;
  bit              reaper_on;
  bit              halted;
  int unsigned     reapers;
  int unsigned     reap_interval = 4;

  // Knobs for the shape of data pointers
  int unsigned     prp1_dword_pct = 0;
  int unsigned     list_offset_pct = 0;
  // Written into bits 31:16 of every doorbell value, which the block ignores
  bit [15:0]       doorbell_reserved = 16'h0;

  // --------------------------------------------------------------------------
  // Memory allocation
  // --------------------------------------------------------------------------
  function automatic longint unsigned alloc_page();
    longint unsigned page;
    if (free_pages.size() != 0) return free_pages.pop_front();
    page = next_data_page;
    next_data_page += PAGE_BYTES;
    return page;
  endfunction

  function automatic longint unsigned alloc_queue_pages(int unsigned bytes);
    longint unsigned base;
    base = next_queue_page;
    next_queue_page += ((bytes + PAGE_BYTES - 1) / PAGE_BYTES + 1) * PAGE_BYTES;
    return base;
  endfunction

  function automatic void reset_state();
    foreach (sqs[i]) sqs[i].valid = 1'b0;
    foreach (cqs[i]) cqs[i].valid = 1'b0;
    live_uid.delete();
    foreach (live_per_sq[i]) live_per_sq[i] = 0;
    foreach (cmd_pages[uid]) begin
      foreach (cmd_pages[uid][i]) free_pages.push_back(cmd_pages[uid][i]);
    end
    cmd_pages.delete();
    generation++;
  endfunction

  // --------------------------------------------------------------------------
  // BAR0 helpers
  // --------------------------------------------------------------------------
  task automatic bar_write(input bit [13:0] addr, input bit [31:0] data);
    if (!halted) csh_tb_top.u_axil.write(addr, data);
  endtask

  task automatic bar_read(input bit [13:0] addr, output bit [31:0] data);
    data = 32'h0;
    if (!halted) csh_tb_top.u_axil.read(addr, data);
  endtask

  task automatic wait_ready(input bit value, input int unsigned limit, output bit ok);
    bit [31:0] csts;
    ok = 1'b0;
    for (int unsigned i = 0; i < limit; i++) begin
      bar_read(BAR_CSTS, csts);
      if (csts[0] == value) begin
        ok = 1'b1;
        return;
      end
      repeat (20) @(posedge clk);
    end
  endtask

  // --------------------------------------------------------------------------
  // Controller enable
  // --------------------------------------------------------------------------
  task automatic enable(input int unsigned admin_size, input bit [2:0] ams);
    bit [31:0] csts;
    bit ok;
    longint unsigned asq;
    longint unsigned acq;

    asq = alloc_queue_pages(admin_size * 64);
    acq = alloc_queue_pages(admin_size * 16);
    csh_tb_top.u_host_mem.fill(acq, admin_size * 16, 8'h00);

    bar_write(BAR_AQA, ((admin_size - 1) << 16) | (admin_size - 1));
    bar_write(BAR_ASQ_LO, asq[31:0]);
    bar_write(BAR_ASQ_HI, asq[63:32]);
    bar_write(BAR_ACQ_LO, acq[31:0]);
    bar_write(BAR_ACQ_HI, acq[63:32]);

    sqs[0] = '{valid: 1'b1, base: asq, size: admin_size, tail: 0, rung_tail: 0, head: 0, cqid: 0,
               next_cid: 16'h0A00};
    cqs[0] = '{valid: 1'b1, base: acq, size: admin_size, head: 0, phase: 1'b1, vector: 0,
               ien: 1'b1, hold: 1'b0, hold_head: 0, reaped: 0};
    csh_tb_top.u_ref.add_cq(0, acq, admin_size, 0, 1'b1);
    csh_tb_top.u_ref.add_sq(0, asq, admin_size, 0);

    bar_write(BAR_CC, (32'd4 << 20) | (32'd6 << 16) | (32'(ams) << 11) | 32'h1);
    wait_ready(1'b1, 2000, ok);
    if (!ok) tb_error("host: CSTS.RDY did not rise after CC.EN was set");
    bar_read(BAR_CSTS, csts);
    if (csts[1]) tb_error("host: CSTS.CFS set after enable");
  endtask

  task automatic disable_controller(output bit ok);
    bit [31:0] cc;
    bar_read(BAR_CC, cc);
    bar_write(BAR_CC, cc & ~32'h1);
    wait_ready(1'b0, 4000, ok);
    if (!ok) tb_error("host: CSTS.RDY did not fall after CC.EN was cleared");
    foreach (sqs[i]) sqs[i].valid = 1'b0;
    foreach (cqs[i]) cqs[i].valid = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // MSI-X table
  // --------------------------------------------------------------------------
  task automatic program_vector(input int unsigned vector, input bit masked);
    bit [13:0] entry;
    longint unsigned addr;
    entry = BAR_MSIX + 14'(16 * vector);
    addr = msix_address(vector);
    bar_write(entry + 0, addr[31:0]);
    bar_write(entry + 4, addr[63:32]);
    bar_write(entry + 8, msix_data(vector));
    csh_tb_top.u_ref.set_vector(vector, addr, msix_data(vector), masked);
    bar_write(entry + 12, {31'h0, masked});
  endtask

  task automatic set_vector_mask(input int unsigned vector, input bit masked);
    csh_tb_top.u_ref.set_mask(vector, masked);
    bar_write(BAR_MSIX + 14'(16 * vector + 12), {31'h0, masked});
  endtask

  // --------------------------------------------------------------------------
  // Submission
  // --------------------------------------------------------------------------
  function automatic bit [15:0] take_cid(int unsigned qid);
    bit [15:0] cid;
    do begin
      cid = sqs[qid].next_cid;
      sqs[qid].next_cid++;
    end while (live_uid.exists((qid << 16) | cid));
    return cid;
  endfunction

  function automatic int unsigned sq_free(int unsigned qid);
    return (sqs[qid].head + sqs[qid].size - sqs[qid].tail - 1) % sqs[qid].size;
  endfunction

  // Write an entry at the tail; the doorbell is rung separately
  task automatic submit_sqe(input int unsigned qid, input sqe_t sqe, output int unsigned uid);
    longint unsigned slot_addr;
    int unsigned slot;
    int unsigned key;
    while (sq_free(qid) == 0 && !halted) @(posedge clk);
    uid = 0;
    if (halted || !sqs[qid].valid) return;
    slot = sqs[qid].tail;
    slot_addr = sqs[qid].base + 64'(slot) * 64;
    for (int i = 0; i < 16; i++) csh_tb_top.u_host_mem.write_dword(slot_addr + 4 * i, sqe[i]);
    uid = csh_tb_top.u_ref.submit(qid, slot, sqe);
    key = (qid << 16) | sqe[0][31:16];
    live_uid[key] = uid;
    live_per_sq[qid]++;
    results[uid] = '{done: 1'b0, status: 15'h0, dw0: 32'h0, sqid: qid, cid: sqe[0][31:16],
                     submit_cycle: cycle, done_cycle: 0};
    sqs[qid].tail = (slot + 1) % sqs[qid].size;
  endtask

  task automatic ring(input int unsigned qid);
    if (sqs[qid].tail == sqs[qid].rung_tail) return;
    sqs[qid].rung_tail = sqs[qid].tail;
    csh_tb_top.u_ref.sq_doorbell(qid, sqs[qid].tail);
    bar_write(sq_tail_doorbell(qid), {doorbell_reserved, 16'(sqs[qid].tail)});
  endtask

  // --------------------------------------------------------------------------
  // Data pointers
  // --------------------------------------------------------------------------

  // Lays out the pages of a transfer and its PRP list, chaining where a list
  // page runs out. list_offset places the list inside its first page.
  function automatic void build_prps(int unsigned uid, int unsigned length, int unsigned prp1_offset,
                                     int unsigned list_offset, output bit [63:0] prp1,
                                     output bit [63:0] prp2);
    longint unsigned pages[$];
    int unsigned first;
    int unsigned remain;
    longint unsigned list_page;
    longint unsigned list_ptr;

    first = PAGE_BYTES - prp1_offset;
    if (first > length) first = length;
    pages.push_back(alloc_page());
    remain = length - first;
    while (remain > 0) begin
      pages.push_back(alloc_page());
      remain -= (remain > PAGE_BYTES) ? PAGE_BYTES : remain;
    end
    foreach (pages[i]) cmd_pages[uid].push_back(pages[i]);

    prp1 = pages[0] + prp1_offset;
    prp2 = 64'h0;
    if (pages.size() == 2) prp2 = pages[1];
    if (pages.size() > 2) begin
      list_page = alloc_page();
      cmd_pages[uid].push_back(list_page);
      list_ptr = list_page + list_offset;
      prp2 = list_ptr;
      for (int i = 1; i < pages.size(); i++) begin
        if ((list_ptr & 64'hFFF) == 64'hFF8 && i < pages.size() - 1) begin
          list_page = alloc_page();
          cmd_pages[uid].push_back(list_page);
          csh_tb_top.u_host_mem.write_qword(list_ptr, list_page);
          list_ptr = list_page;
        end
        csh_tb_top.u_host_mem.write_qword(list_ptr, pages[i]);
        list_ptr += 8;
      end
    end
  endfunction

  function automatic sqe_t io_sqe(bit [7:0] opcode, bit [15:0] cid, int unsigned nsid,
                                  longint unsigned slba, int unsigned nlb, bit [63:0] prp1,
                                  bit [63:0] prp2);
    sqe_t sqe;
    foreach (sqe[i]) sqe[i] = 32'h0;
    sqe[0] = {cid, 8'h00, opcode};
    sqe[1] = nsid;
    sqe[6] = prp1[31:0];
    sqe[7] = prp1[63:32];
    sqe[8] = prp2[31:0];
    sqe[9] = prp2[63:32];
    sqe[10] = slba[31:0];
    sqe[11] = slba[63:32];
    sqe[12] = {16'h0, 16'(nlb)};
    return sqe;
  endfunction

  // A Read or Write with host pages laid out by the knobs or the caller
  task automatic submit_io(input int unsigned qid, input bit [7:0] opcode, input int unsigned nsid,
                           input longint unsigned slba, input int unsigned nlb,
                           input int prp1_offset, input int list_offset, output int unsigned uid);
    int unsigned length;
    int unsigned shift;
    int unsigned expected_uid;
    bit [63:0] prp1;
    bit [63:0] prp2;
    bit [15:0] cid;
    sqe_t sqe;

    while (sq_free(qid) == 0 && !halted) @(posedge clk);
    uid = 0;
    if (halted || !sqs[qid].valid) return;
    shift = csh_tb_top.u_ref.ns_shift[(nsid >= 1 && nsid <= 4) ? nsid : 1];
    length = (nlb + 1) << shift;
    if (prp1_offset < 0) prp1_offset = ($urandom % 100 < prp1_dword_pct) ? 4 * ($urandom % 1024) : 0;
    if (list_offset < 0) list_offset = ($urandom % 100 < list_offset_pct) ? 8 * ($urandom % 512) : 0;

    expected_uid = csh_tb_top.u_ref.next_uid;
    cid = take_cid(qid);
    build_prps(expected_uid, length, prp1_offset, list_offset, prp1, prp2);
    if (opcode == OPC_WRITE) write_host_data(expected_uid, prp1, prp2, length);
    sqe = io_sqe(opcode, cid, nsid, slba, nlb, prp1, prp2);
    submit_sqe(qid, sqe, uid);
    if (uid != 0 && uid != expected_uid) tb_error($sformatf("host: command number %0d, expected %0d", uid, expected_uid));
  endtask

  // Fill the source bytes of a Write by walking its own PRPs
  function automatic void write_host_data(int unsigned uid, bit [63:0] prp1, bit [63:0] prp2,
                                          int unsigned length);
    longint unsigned addrs[$];
    int unsigned first;
    int unsigned remain;
    longint unsigned list_ptr;
    int unsigned t;

    first = PAGE_BYTES - prp1[11:0];
    if (first > length) first = length;
    for (int unsigned i = 0; i < first; i++) csh_tb_top.u_host_mem.write_byte(prp1 + i, host_pattern(uid, i));
    t = first;
    remain = length - first;
    if (remain == 0) return;
    if (remain <= PAGE_BYTES) begin
      for (int unsigned i = 0; i < remain; i++) csh_tb_top.u_host_mem.write_byte(prp2 + i, host_pattern(uid, t + i));
      return;
    end
    list_ptr = prp2;
    while (remain > 0) begin
      bit [63:0] entry;
      int unsigned piece;
      entry = csh_tb_top.u_host_mem.read_qword(list_ptr);
      if ((list_ptr & 64'hFFF) == 64'hFF8 && remain > PAGE_BYTES) begin
        list_ptr = entry;
        continue;
      end
      piece = remain > PAGE_BYTES ? PAGE_BYTES : remain;
      for (int unsigned i = 0; i < piece; i++) csh_tb_top.u_host_mem.write_byte(entry + i, host_pattern(uid, t + i));
      t += piece;
      remain -= piece;
      list_ptr += 8;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Admin commands
  // --------------------------------------------------------------------------
  function automatic sqe_t admin_sqe(bit [7:0] opcode, bit [15:0] cid);
    sqe_t sqe;
    foreach (sqe[i]) sqe[i] = 32'h0;
    sqe[0] = {cid, 8'h00, opcode};
    return sqe;
  endfunction

  task automatic admin_submit(input sqe_t sqe, output int unsigned uid);
    submit_sqe(0, sqe, uid);
    ring(0);
  endtask

  task automatic wait_done(input int unsigned uid, input int unsigned limit, output bit ok);
    longint unsigned start;
    start = cycle;
    ok = 1'b0;
    while (cycle - start < limit && !halted) begin
      if (results[uid].done) begin
        ok = 1'b1;
        return;
      end
      @(posedge clk);
    end
    if (!halted)
      tb_error($sformatf("host: SQ %0d CID %0d did not complete within %0d cycles", results[uid].sqid,
                         results[uid].cid, limit));
  endtask

  task automatic admin(input sqe_t sqe, output bit [14:0] status, output bit [31:0] dw0);
    int unsigned uid;
    bit ok;
    sqe[0][31:16] = take_cid(0);
    admin_submit(sqe, uid);
    wait_done(uid, 200000, ok);
    status = results[uid].status;
    dw0 = results[uid].dw0;
  endtask

  task automatic create_cq(input int unsigned qid, input int unsigned size, input int unsigned vector,
                           input bit ien, output bit [14:0] status);
    sqe_t sqe;
    bit [31:0] dw0;
    longint unsigned base;
    base = alloc_queue_pages(size * 16);
    csh_tb_top.u_host_mem.fill(base, size * 16, 8'h00);
    sqe = admin_sqe(ADM_CREATE_CQ, 0);
    sqe[6] = base[31:0];
    sqe[7] = base[63:32];
    sqe[10] = ((size - 1) << 16) | qid;
    sqe[11] = (vector << 16) | (32'(ien) << 1) | 32'h1;
    cqs[qid] = '{valid: 1'b0, base: base, size: size, head: 0, phase: 1'b1, vector: vector,
                 ien: ien, hold: 1'b0, hold_head: 0, reaped: 0};
    // The model must know the queue before its first entry can arrive
    csh_tb_top.u_ref.add_cq(qid, base, size, vector, ien);
    admin(sqe, status, dw0);
    if (status == ST_SUCCESS) cqs[qid].valid = 1'b1;
    else csh_tb_top.u_ref.remove_cq(qid);
  endtask

  task automatic create_sq(input int unsigned qid, input int unsigned size, input int unsigned cqid,
                           input int unsigned prio, output bit [14:0] status);
    sqe_t sqe;
    bit [31:0] dw0;
    longint unsigned base;
    base = alloc_queue_pages(size * 64);
    sqe = admin_sqe(ADM_CREATE_SQ, 0);
    sqe[6] = base[31:0];
    sqe[7] = base[63:32];
    sqe[10] = ((size - 1) << 16) | qid;
    sqe[11] = (cqid << 16) | (32'(prio) << 1) | 32'h1;
    admin(sqe, status, dw0);
    if (status == ST_SUCCESS) begin
      sqs[qid] = '{valid: 1'b1, base: base, size: size, tail: 0, rung_tail: 0, head: 0, cqid: cqid,
                   next_cid: 16'(qid * 16'h0100)};
      csh_tb_top.u_ref.add_sq(qid, base, size, cqid);
    end
  endtask

  task automatic delete_sq(input int unsigned qid, output bit [14:0] status);
    sqe_t sqe;
    bit [31:0] dw0;
    sqe = admin_sqe(ADM_DELETE_SQ, 0);
    sqe[10] = qid;
    csh_tb_top.u_ref.allow_implicit_sq(qid);
    admin(sqe, status, dw0);
    if (status == ST_SUCCESS) begin
      sqs[qid].valid = 1'b0;
      csh_tb_top.u_ref.remove_sq(qid);
    end
  endtask

  task automatic delete_cq(input int unsigned qid, output bit [14:0] status);
    sqe_t sqe;
    bit [31:0] dw0;
    sqe = admin_sqe(ADM_DELETE_CQ, 0);
    sqe[10] = qid;
    admin(sqe, status, dw0);
    if (status == ST_SUCCESS) begin
      cqs[qid].valid = 1'b0;
      csh_tb_top.u_ref.remove_cq(qid);
    end
  endtask

  // One I/O pair with its own vector, unmasked
  task automatic make_pair(input int unsigned qid, input int unsigned size, input int unsigned prio);
    bit [14:0] status;
    program_vector(qid, 1'b0);
    create_cq(qid, size, qid, 1'b1, status);
    if (status != ST_SUCCESS) tb_error($sformatf("host: Create I/O CQ %0d failed with %s", qid, status_name(status)));
    create_sq(qid, size, qid, prio, status);
    if (status != ST_SUCCESS) tb_error($sformatf("host: Create I/O SQ %0d failed with %s", qid, status_name(status)));
  endtask

  // --------------------------------------------------------------------------
  // Reaping by phase tag
  // --------------------------------------------------------------------------
  task automatic reap_queue(input int unsigned qid, output int unsigned count);
    count = 0;
    forever begin
      longint unsigned addr;
      bit [31:0] dw2;
      bit [31:0] dw3;
      int unsigned key;
      int unsigned uid;
      if (cqs[qid].hold && cqs[qid].head == cqs[qid].hold_head) break;
      addr = cqs[qid].base + 64'(cqs[qid].head) * 16;
      dw3 = csh_tb_top.u_host_mem.read_dword(addr + 12);
      if (dw3[16] != cqs[qid].phase) break;
      dw2 = csh_tb_top.u_host_mem.read_dword(addr + 8);
      key = (dw2[31:16] << 16) | dw3[15:0];
      if (live_uid.exists(key)) begin
        uid = live_uid[key];
        live_uid.delete(key);
        live_per_sq[results[uid].sqid]--;
        results[uid].done = 1'b1;
        results[uid].status = dw3[31:17];
        results[uid].dw0 = csh_tb_top.u_host_mem.read_dword(addr);
        results[uid].done_cycle = cycle;
        if (cmd_pages.exists(uid)) begin
          foreach (cmd_pages[uid][i]) free_pages.push_back(cmd_pages[uid][i]);
          cmd_pages.delete(uid);
        end
      end
      if (dw2[31:16] < NUM_QUEUES) sqs[dw2[31:16]].head = dw2[15:0];
      cqs[qid].head = (cqs[qid].head + 1) % cqs[qid].size;
      if (cqs[qid].head == 0) cqs[qid].phase = !cqs[qid].phase;
      cqs[qid].reaped++;
      reaped_total++;
      count++;
    end
    if (count != 0) begin
      csh_tb_top.u_ref.cq_doorbell(qid, cqs[qid].head);
      bar_write(cq_head_doorbell(qid), {doorbell_reserved, 16'(cqs[qid].head)});
    end
  endtask

  task automatic reaper();
    int unsigned my_generation;
    my_generation = generation;
    halted = 1'b0;
    reapers++;
    while (reaper_on && my_generation == generation && !halted) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        int unsigned count;
        if (cqs[q].valid && rst_n) reap_queue(q, count);
      end
      repeat (reap_interval) @(posedge clk);
    end
    reapers--;
  endtask

  task automatic stop();
    reaper_on = 1'b0;
    halted = 1'b1;
    csh_tb_top.u_axil.port.flush();
    while (reapers != 0) @(posedge clk);
  endtask

  // Leave a CQ unreaped from its current head, or release it
  function automatic void hold_cq(int unsigned qid, bit hold);
    cqs[qid].hold = hold;
    cqs[qid].hold_head = cqs[qid].head;
  endfunction

  function automatic int unsigned live_count();
    return live_uid.size();
  endfunction

endmodule
