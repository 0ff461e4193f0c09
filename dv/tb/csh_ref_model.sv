// ============================================================================
// csh_ref_model.sv
// Transaction-level reference model and scoreboard
// ============================================================================

`timescale 1ns / 1ps

import csh_tb_pkg::*;

class csh_ref_model;

  csh_sparse_mem host;
  csh_sparse_mem flash;

  function new(csh_sparse_mem host_store, csh_sparse_mem flash_store);
    host = host_store;
    flash = flash_store;
  endfunction

  // --------------------------------------------------------------------------
  // Namespace and queue state as the host programmed it
  // --------------------------------------------------------------------------
  bit              ns_active[5];
  int unsigned     ns_shift[5] = '{9, 9, 9, 9, 9};
  longint unsigned ns_size[5];

  typedef struct {
    bit              valid;
    longint unsigned base;
    int unsigned     size;
    int unsigned     tail;
    bit              phase;
    int unsigned     head;
    int unsigned     vector;
    bit              ien;
    longint unsigned entries;
  } cq_t;

  typedef struct {
    bit              valid;
    longint unsigned base;
    int unsigned     size;
    int unsigned     cqid;
    int unsigned     tail;
    int unsigned     last_head;
    int unsigned     fetch;
    longint unsigned submitted;
  } sq_t;

  cq_t cqs[NUM_QUEUES];
  sq_t sqs[NUM_QUEUES];

  // After a host error on an SQ fetch the heads reported for that SQ are
  // undefined until the controller is disabled
  bit  sq_head_unknown[NUM_QUEUES];

  typedef struct {
    longint unsigned addr;
    bit [31:0]       data;
    bit              masked;
    longint unsigned owed;
    bit              unmask_grace;
    longint unsigned messages;
    longint unsigned entries;
  } vector_t;

  vector_t vectors[NUM_VECTORS];
  bit      msix_exact = 1;
  // With aggregation a message signals one or more earlier entries, and an
  // entry may be written before the message of an earlier one goes out
  bit      msix_aggregated = 0;

  // Entries not yet paired with a message, so that aggregated mode still
  // accepts one message per entry when nothing was merged
  longint unsigned unpaired[NUM_VECTORS];

  // Vectors that must send nothing, set by a test once its mask is known to
  // be in effect (held BAR0 read)
  bit      quiet[NUM_VECTORS];
  bit      quiet_all;

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  typedef enum int {DATA_NONE, DATA_FLASH, DATA_IDENTIFY} data_kind_t;

  typedef struct {
    int unsigned     uid;
    int unsigned     sqid;
    int unsigned     cid;
    int unsigned     slot;
    longint unsigned sq_index;
    sqe_t            sqe;
    bit [7:0]        opcode;
    bit              hw_path;
    bit              status_known;
    bit [14:0]       status;
    bit [14:0]       alt_status[$];
    bit              any_status;
    bit              dw0_known;
    bit [31:0]       dw0;
    data_kind_t      data_kind;
    int unsigned     identify_cns;
    int unsigned     nsid;
    longint unsigned slba;
    int unsigned     nlb;
    int unsigned     length;
    longint unsigned bytes_expected;
    longint unsigned bytes_seen;
    bit              to_backend;
    bit              be_seen;
    int unsigned     be_ctx;
    bit [15:0]       be_seq;
    bit              fetched;
    longint          fetch_index;
    longint          number;
    bit              completed;
    bit              implicit_ok;
    bit [14:0]       seen_status;
    bit [31:0]       seen_dw0;
    longint unsigned submit_cycle;
    longint unsigned complete_cycle;
    longint unsigned pages[$];
    bit              done_seen;
    int unsigned     done_slots;
    longint unsigned done_cycle;
    int unsigned     chunks_returned;
    longint unsigned chunk_cycle;
    int unsigned     pending_b;
    longint unsigned last_b_cycle;
  } cmd_t;

  cmd_t        commands[int unsigned];
  int unsigned live[int unsigned];
  int unsigned next_uid = 1;

  // Host pages that a command may write, with the transfer offset of byte 0
  typedef struct {
    int unsigned     uid;
    longint          xfer_base;
    int unsigned     low;
    int unsigned     high;
    bit [4095:0]     written;
  } page_map_t;

  page_map_t page_map[longint unsigned];

  // Flash image of completed Writes, by namespace byte address
  bit [7:0]        flash_image[longint unsigned];
  bit              flash_unknown[longint unsigned];

  // Host write bursts by order number, and the chunk each one belongs to
  int unsigned     burst_uid[longint unsigned];
  int unsigned     burst_chunk[longint unsigned];
  int unsigned     chunk_pending_b[int unsigned][64];
  int unsigned     chunk_bytes[int unsigned][64];
  int unsigned     ctx_uid[int unsigned];
  // PRP list pages, each with the command that walks it
  int unsigned     list_page[longint unsigned];
  int unsigned     read_kind[32];
  int unsigned     data_reads;
  int unsigned     data_reads_max;
  int unsigned     reads_out;

  longint unsigned completions;
  longint unsigned first_cqe_cycle;
  longint unsigned last_cqe_cycle;
  longint unsigned data_bytes_checked;
  longint unsigned flash_bytes_checked;

  function int unsigned key_of(int unsigned sqid, int unsigned cid);
    return (sqid << 16) | cid;
  endfunction

  function void reset_state();
    commands.delete();
    live.delete();
    page_map.delete();
    burst_uid.delete();
    burst_chunk.delete();
    chunk_pending_b.delete();
    chunk_bytes.delete();
    ctx_uid.delete();
    list_page.delete();
    mark_cycle.delete();
    mark_kind.delete();
    observe_block_reset();
    data_reads = 0;
    reads_out = 0;
    foreach (read_kind[i]) read_kind[i] = 0;
    foreach (cqs[i]) cqs[i].valid = 1'b0;
    foreach (sqs[i]) sqs[i].valid = 1'b0;
    quiet_all = 1'b0;
    foreach (vectors[i]) begin
      quiet[i] = 1'b0;
      vectors[i].masked = 1'b1;
      vectors[i].owed = 0;
      unpaired[i] = 0;
      vectors[i].unmask_grace = 1'b0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Configuration from the host and firmware sides
  // --------------------------------------------------------------------------
  function void set_namespace(int unsigned nsid, bit active, int unsigned shift,
                                        longint unsigned size);
    ns_active[nsid] = active;
    ns_shift[nsid] = shift;
    ns_size[nsid] = size;
  endfunction

  function void add_cq(int unsigned qid, longint unsigned base, int unsigned size,
                                 int unsigned vector, bit ien);
    cqs[qid].valid = 1'b1;
    cqs[qid].base = base;
    cqs[qid].size = size;
    cqs[qid].tail = 0;
    cqs[qid].phase = 1'b1;
    cqs[qid].head = 0;
    cqs[qid].vector = vector;
    cqs[qid].ien = ien;
    cqs[qid].entries = 0;
  endfunction

  function void add_sq(int unsigned qid, longint unsigned base, int unsigned size,
                                 int unsigned cqid);
    sqs[qid].valid = 1'b1;
    sqs[qid].base = base;
    sqs[qid].fetch = 0;
    sqs[qid].size = size;
    sqs[qid].cqid = cqid;
    sqs[qid].tail = 0;
    sqs[qid].last_head = 0;
    sqs[qid].submitted = 0;
    sq_head_unknown[qid] = 1'b0;
  endfunction

  function void remove_sq(int unsigned qid);
    sqs[qid].valid = 1'b0;
  endfunction

  function void remove_cq(int unsigned qid);
    cqs[qid].valid = 1'b0;
  endfunction

  function void sq_doorbell(int unsigned qid, int unsigned tail);
    sqs[qid].tail = tail;
  endfunction

  function void cq_doorbell(int unsigned qid, int unsigned head);
    cqs[qid].head = head;
  endfunction

  function void set_vector(int unsigned vector, longint unsigned addr, bit [31:0] data,
                                     bit masked);
    vectors[vector].addr = addr;
    vectors[vector].data = data;
    vectors[vector].masked = masked;
  endfunction

  // An unmask with a pending bit set queues one message. A message of the
  // vector that was queued earlier and looked up after the unmask clears the
  // bit but does not drop it, so it may go out with no entry of its own.
  function void set_mask(int unsigned vector, bit masked);
    if (vectors[vector].masked && !masked && vectors[vector].owed != 0) vectors[vector].unmask_grace = 1'b1;
    vectors[vector].masked = masked;
  endfunction

  // The fall of the Function Mask queues one message per pending vector, like
  // an unmask of each
  function void fn_mask_fall();
    for (int v = 0; v < NUM_VECTORS; v++)
      if (!vectors[v].masked && vectors[v].owed != 0) vectors[v].unmask_grace = 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Flash image
  // --------------------------------------------------------------------------
  function longint unsigned flash_key(int unsigned nsid, longint unsigned lba,
                                                int unsigned offset);
    return (longint'(nsid) << 56) | ((lba << ns_shift[nsid]) + offset);
  endfunction

  function bit [7:0] expected_flash(int unsigned nsid, longint unsigned lba,
                                              int unsigned offset);
    longint unsigned key = flash_key(nsid, lba, offset);
    if (flash_image.exists(key)) return flash_image[key];
    return flash_pattern(nsid, lba, offset);
  endfunction

  // What the back end holds, read from its store
  function bit [7:0] stored_flash(int unsigned nsid, longint unsigned lba, int unsigned offset);
    longint unsigned addr;
    addr = (longint'(nsid) << 52) + (lba << ns_shift[nsid]) + offset;
    if (flash.exists(addr)) return flash.read_byte(addr);
    return flash_pattern(nsid, lba, offset);
  endfunction

  function bit flash_is_unknown(int unsigned nsid, longint unsigned lba,
                                          int unsigned offset);
    return flash_unknown.exists(flash_key(nsid, lba, offset));
  endfunction

  // --------------------------------------------------------------------------
  // PRP walk over host memory, as the host laid it out
  // --------------------------------------------------------------------------
  function bit map_pages(int unsigned uid, bit [63:0] prp1, bit [63:0] prp2,
                                   int unsigned length, output bit bad_offset);
    int unsigned remain;
    int unsigned offset;
    longint unsigned list_ptr;
    int unsigned first;

    bad_offset = 1'b0;
    first = PAGE_BYTES - prp1[11:0];
    if (first > length) first = length;
    add_page(uid, prp1, 0, first);
    remain = length - first;
    offset = first;
    if (remain == 0) return 1'b1;
    if (remain <= PAGE_BYTES) begin
      if (prp2[11:0] != 0) bad_offset = 1'b1;
      add_page(uid, prp2, offset, remain);
      return 1'b1;
    end
    if (prp2[2:0] != 0) begin
      bad_offset = 1'b1;
      return 1'b1;
    end
    list_ptr = prp2;
    while (remain > 0) begin
      bit [63:0] entry;
      int unsigned piece;
      if (!list_page.exists(list_ptr >> 12)) begin
        list_page[list_ptr >> 12] = uid;
        commands[uid].pages.push_back(list_ptr >> 12);
      end
      entry = host.read_qword(list_ptr);
      // A chain pointer with an offset ends the walk, no host access may use it
      if ((list_ptr & 64'hFFF) == 64'hFF8 && remain > PAGE_BYTES) begin
        if (entry[11:0] != 0) begin
          bad_offset = 1'b1;
          return 1'b1;
        end
        list_ptr = entry;
        continue;
      end
      if (entry[11:0] != 0) bad_offset = 1'b1;
      piece = remain > PAGE_BYTES ? PAGE_BYTES : remain;
      add_page(uid, entry, offset, piece);
      offset += piece;
      remain -= piece;
      list_ptr += 8;
    end
    return 1'b1;
  endfunction

  function void add_page(int unsigned uid, longint unsigned addr, int unsigned xfer_offset,
                                   int unsigned length);
    longint unsigned page = addr >> 12;
    page_map_t entry;
    if (page_map.exists(page)) begin
      tb_error($sformatf("ref: host page %h given to command %0d is still owned by command %0d",
                         addr, uid, page_map[page].uid));
      return;
    end
    entry.uid = uid;
    entry.xfer_base = longint'(xfer_offset) - longint'(addr & 64'hFFF);
    entry.low = addr & 64'hFFF;
    entry.high = entry.low + length;
    entry.written = '0;
    page_map[page] = entry;
    commands[uid].pages.push_back(page);
  endfunction

  function void release_pages(int unsigned uid);
    foreach (commands[uid].pages[i]) begin
      page_map.delete(commands[uid].pages[i]);
      list_page.delete(commands[uid].pages[i]);
    end
    commands[uid].pages.delete();
    chunk_pending_b.delete(uid);
    chunk_bytes.delete(uid);
  endfunction

  // --------------------------------------------------------------------------
  // Submission and expected status
  // --------------------------------------------------------------------------
  function int unsigned submit(int unsigned sqid, int unsigned slot, sqe_t sqe);
    cmd_t cmd;
    int unsigned uid;
    bit [63:0] prp1;
    bit [63:0] prp2;
    bit bad_offset;
    int unsigned key;

    uid = next_uid++;
    cmd.uid = uid;
    cmd.sqid = sqid;
    cmd.cid = sqe[0][31:16];
    cmd.slot = slot;
    cmd.sq_index = sqs[sqid].submitted;
    sqs[sqid].submitted++;
    cmd.sqe = sqe;
    cmd.opcode = sqe[0][7:0];
    cmd.nsid = sqe[1];
    cmd.slba = {sqe[11], sqe[10]};
    cmd.nlb = sqe[12][15:0];
    cmd.data_kind = DATA_NONE;
    cmd.submit_cycle = cycle;
    cmd.status_known = 1'b0;
    cmd.status = ST_SUCCESS;
    cmd.any_status = 1'b0;
    cmd.dw0_known = 1'b0;
    cmd.to_backend = 1'b0;
    cmd.hw_path = (sqid != 0) && (cmd.opcode == OPC_READ || cmd.opcode == OPC_WRITE ||
                                 cmd.opcode == OPC_FLUSH);
    prp1 = {sqe[7], sqe[6]};
    prp2 = {sqe[9], sqe[8]};

    key = key_of(sqid, cmd.cid);
    if (live.exists(key))
      tb_error($sformatf("ref: SQ %0d CID %0d submitted while its previous use is live", sqid, cmd.cid));
    commands[uid] = cmd;
    live[key] = uid;

    if (!cmd.hw_path) return uid;

    // Status that the parser must give
    cmd.status_known = 1'b1;
    if (cmd.opcode == OPC_FLUSH) begin
      if (!(cmd.nsid == 32'hFFFF_FFFF || (cmd.nsid >= 1 && cmd.nsid <= NUM_NS && ns_active[cmd.nsid])))
        cmd.status = ST_INVALID_NS;
      else
        cmd.to_backend = 1'b1;
      commands[uid] = cmd;
      return uid;
    end

    // Checks in the order the parser applies them
    if (cmd.nsid >= 1 && cmd.nsid <= NUM_NS) cmd.length = (cmd.nlb + 1) << ns_shift[cmd.nsid];
    if (sqe[0][15:14] != 2'b00) begin
      cmd.status = ST_INVALID_FIELD;
    end else if (!(cmd.nsid >= 1 && cmd.nsid <= NUM_NS && ns_active[cmd.nsid])) begin
      cmd.status = ST_INVALID_NS;
    end else if (cmd.length > MDTS_BYTES) begin
      cmd.status = ST_INVALID_FIELD;
    end else if (cmd.slba + cmd.nlb + 1 > ns_size[cmd.nsid] || cmd.slba + cmd.nlb + 1 < cmd.slba) begin
      cmd.status = ST_LBA_RANGE;
    end else if (prp1[1:0] != 2'b00) begin
      cmd.status = ST_PRP_OFFSET;
    end else if (prp1[11:0] + cmd.length > PAGE_BYTES && prp1[11:0] + cmd.length <= 2 * PAGE_BYTES &&
                 prp2[11:0] != 0) begin
      cmd.status = ST_PRP_OFFSET;
    end else if (prp1[11:0] + cmd.length > 2 * PAGE_BYTES && prp2[2:0] != 0) begin
      cmd.status = ST_PRP_OFFSET;
    end else begin
      commands[uid] = cmd;
      void'(map_pages(uid, prp1, prp2, cmd.length, bad_offset));
      cmd.pages = commands[uid].pages;
      cmd.to_backend = 1'b1;
      if (cmd.opcode == OPC_READ) cmd.data_kind = DATA_FLASH;
      // A bad list entry is found while walking, after some data may have moved
      if (bad_offset) cmd.status = ST_PRP_OFFSET;
      else cmd.bytes_expected = cmd.length;
    end
    commands[uid] = cmd;
    return uid;
  endfunction

  // A PRP list error is found while walking, so it may reach the back end or not
  function void allow_status(int unsigned uid, bit [14:0] status);
    commands[uid].alt_status.push_back(status);
  endfunction

  function void expect_status(int unsigned uid, bit [14:0] status);
    commands[uid].status_known = 1'b1;
    commands[uid].status = status;
  endfunction

  function void allow_any_status(int unsigned uid);
    commands[uid].any_status = 1'b1;
  endfunction

  // Data pages of a firmware command that returns Identify data
  function void expect_identify(int unsigned uid, int unsigned cns, bit [63:0] prp1,
                                          bit [63:0] prp2);
    bit bad_offset;
    commands[uid].data_kind = DATA_IDENTIFY;
    commands[uid].identify_cns = cns;
    commands[uid].length = PAGE_BYTES;
    commands[uid].bytes_expected = PAGE_BYTES;
    void'(map_pages(uid, prp1, prp2, PAGE_BYTES, bad_offset));
  endfunction

  // Host pages that a firmware command reads, so no host write may hit them
  function void expect_host_pages(int unsigned uid, bit [63:0] prp1, bit [63:0] prp2,
                                  int unsigned length);
    bit bad_offset;
    commands[uid].length = length;
    void'(map_pages(uid, prp1, prp2, length, bad_offset));
  endfunction

  // Commands that may be freed without a completion entry
  function void allow_implicit_sq(int unsigned sqid);
    foreach (commands[uid]) begin
      if (!commands[uid].completed && commands[uid].sqid == sqid) commands[uid].implicit_ok = 1'b1;
    end
  endfunction

  function void allow_implicit_all();
    foreach (commands[uid]) begin
      if (!commands[uid].completed) commands[uid].implicit_ok = 1'b1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Firmware-side observations
  // --------------------------------------------------------------------------
  function void observe_mailbox(int unsigned sqid, bit [31:0] dwords[16]);
    int unsigned key;
    int unsigned uid;
    key = key_of(sqid, dwords[0][31:16]);
    if (!live.exists(key)) begin
      tb_error($sformatf("ref: mailbox entry SQ %0d CID %0d matches no submitted command",
                         sqid, dwords[0][31:16]));
      return;
    end
    uid = live[key];
    if (commands[uid].hw_path)
      tb_error($sformatf("ref: hardware-path command SQ %0d CID %0d reached the mailbox", sqid,
                         commands[uid].cid));
    for (int i = 0; i < 16; i++) begin
      if (dwords[i] != commands[uid].sqe[i])
        tb_error($sformatf("ref: mailbox entry SQ %0d CID %0d dword %0d is %h, submitted %h", sqid,
                           commands[uid].cid, i, dwords[i], commands[uid].sqe[i]));
    end
  endfunction

  function void observe_fw_completion(int unsigned sqid, int unsigned cid,
                                                bit [14:0] status, bit [31:0] dw0);
    int unsigned key;
    int unsigned uid;
    key = key_of(sqid, cid);
    if (!live.exists(key)) return;
    uid = live[key];
    commands[uid].status_known = 1'b1;
    commands[uid].status = status;
    commands[uid].dw0_known = 1'b1;
    commands[uid].dw0 = dw0;
  endfunction

  // --------------------------------------------------------------------------
  // Back-end descriptors
  // --------------------------------------------------------------------------
  function void observe_be_cmd(int unsigned ctx, bit [7:0] opcode, int unsigned nsid,
                                         longint unsigned slba, int unsigned nlb, bit fua,
                                         int unsigned chunks, int unsigned sqid, int unsigned cid,
                                         bit [15:0] seq);
    int unsigned key;
    int unsigned uid;
    int unsigned want_chunks;
    key = key_of(sqid, cid);
    if (!live.exists(key)) begin
      tb_error($sformatf("ref: descriptor ctx %0d for SQ %0d CID %0d matches no live command",
                         ctx, sqid, cid));
      return;
    end
    uid = live[key];
    if (!commands[uid].to_backend) begin
      tb_error($sformatf("ref: SQ %0d CID %0d reached the back end, expected %s", sqid, cid,
                         status_name(commands[uid].status)));
    end
    if (commands[uid].be_seen)
      tb_error($sformatf("ref: second descriptor for SQ %0d CID %0d", sqid, cid));
    want_chunks = (opcode == OPC_FLUSH) ? 0 : (commands[uid].length + CHUNK_BYTES - 1) / CHUNK_BYTES;
    // A Flush carries SLBA and NLB of 0 whatever the entry holds
    if (opcode != commands[uid].opcode || nsid != commands[uid].nsid ||
        slba != ((opcode == OPC_FLUSH) ? 64'h0 : commands[uid].slba) ||
        nlb != ((opcode == OPC_FLUSH) ? 0 : commands[uid].nlb) ||
        fua != commands[uid].sqe[12][30] || chunks != want_chunks)
      tb_error($sformatf("ref: descriptor SQ %0d CID %0d opc %h ns %0d slba %0d nlb %0d fua %0d chunks %0d, expected opc %h ns %0d slba %0d nlb %0d fua %0d chunks %0d",
                         sqid, cid, opcode, nsid, slba, nlb, fua, chunks, commands[uid].opcode,
                         commands[uid].nsid, commands[uid].slba, commands[uid].nlb,
                         commands[uid].sqe[12][30], want_chunks));
    // The previous owner may still wait for its CQ entry, but its back-end traffic is over
    if (ctx_uid.exists(ctx) && commands.exists(ctx_uid[ctx])) begin
      int unsigned old;
      old = ctx_uid[ctx];
      if (!commands[old].done_seen || commands[old].chunks_returned != commands[old].done_slots)
        tb_error($sformatf("ref: ctx %0d given to SQ %0d CID %0d before SQ %0d CID %0d had its done and all %0d slots back (%0d)",
                           ctx, sqid, cid, commands[old].sqid, commands[old].cid, commands[old].done_slots,
                           commands[old].chunks_returned));
    end
    commands[uid].be_seen = 1'b1;
    commands[uid].be_ctx = ctx;
    commands[uid].be_seq = seq;
    note_number(uid, seq);
    if (seq - newest_seq < 16'd32768) newest_seq = seq;
    ctx_uid[ctx] = uid;
  endfunction

  function void observe_be_done(int unsigned ctx, bit [14:0] status, int unsigned slots);
    int unsigned uid;
    int unsigned chunks;
    if (!ctx_uid.exists(ctx)) return;
    uid = ctx_uid[ctx];

    // Success with a slot missing breaks rule B10 and gives Internal Error,
    // unless the test expects an error recorded earlier
    chunks = (commands[uid].opcode == OPC_FLUSH) ? 0 : (commands[uid].length + CHUNK_BYTES - 1) / CHUNK_BYTES;
    if (status == ST_SUCCESS && slots != chunks && commands[uid].status_known &&
        commands[uid].status == ST_SUCCESS)
      commands[uid].status = ST_INTERNAL_ERROR;

    commands[uid].done_seen = 1'b1;
    commands[uid].done_slots = slots;
    commands[uid].done_cycle = cycle;
  endfunction

  // A Read chunk is released only after its host writes have B responses
  function void observe_be_chunk(int unsigned ctx, int unsigned chunk, bit err);
    int unsigned uid;
    int unsigned want;
    if (!ctx_uid.exists(ctx)) return;
    uid = ctx_uid[ctx];
    commands[uid].chunks_returned++;
    commands[uid].chunk_cycle = cycle;
    if (err || commands[uid].opcode != OPC_READ || commands[uid].data_kind != DATA_FLASH) return;
    want = commands[uid].length - chunk * CHUNK_BYTES;
    if (want > CHUNK_BYTES) want = CHUNK_BYTES;
    if (chunk_bytes[uid][chunk] != want || chunk_pending_b[uid][chunk] != 0)
      tb_error($sformatf("ref: Read chunk %0d of SQ %0d CID %0d returned clean with %0d of %0d bytes written and %0d bursts without B",
                         chunk, commands[uid].sqid, commands[uid].cid, chunk_bytes[uid][chunk], want,
                         chunk_pending_b[uid][chunk]));
  endfunction

  // --------------------------------------------------------------------------
  // Fetch order and unwrapped sequence numbers
  // --------------------------------------------------------------------------
  // Entries are numbered in fetch issue order, so the count of entries in
  // issued SQ reads gives each command a number that does not wrap. Entries
  // of a failed fetch get no number, and the lag taken from the last
  // descriptor corrects for them.
  longint unsigned entries_fetched;
  longint          number_lag;
  longint unsigned hits_checked;

  function void note_fetch(int q, longint unsigned addr);
    bit [31:0] dword0;
    int unsigned key;
    dword0 = host.read_dword(addr);
    key = key_of(q, dword0[31:16]);
    if (live.exists(key) && !commands[live[key]].fetched) begin
      commands[live[key]].fetched = 1'b1;
      commands[live[key]].fetch_index = longint'(entries_fetched);
    end
    entries_fetched++;
  endfunction

  // The number with these low bits nearest to the estimate
  function longint unwrap_near(bit [15:0] seq, longint estimate);
    bit [15:0] delta;
    delta = seq - estimate[15:0];
    return estimate + longint'($signed(delta));
  endfunction

  function void note_number(int unsigned uid, bit [15:0] seq);
    longint estimate;
    estimate = longint'(entries_fetched) - number_lag;
    if (commands[uid].fetched) estimate = commands[uid].fetch_index - number_lag;
    commands[uid].number = unwrap_near(seq, estimate);
    if (commands[uid].fetched) number_lag = commands[uid].fetch_index - commands[uid].number;
  endfunction

  // An abort carries a number already assigned, so it lies at or below the
  // next number
  function longint abort_number(bit [15:0] seq);
    longint next_number;
    bit [15:0] behind;
    next_number = longint'(entries_fetched) - number_lag;
    behind = next_number[15:0] - seq;
    return next_number - longint'(behind);
  endfunction

  // A command that the back end ends after an abort must be numbered before it
  function void check_be_hit(int unsigned sqid, int unsigned cid, bit [1:0] kind, bit [15:0] seq,
                             longint number);
    int unsigned uid;
    if (!live.exists(key_of(sqid, cid))) return;
    uid = live[key_of(sqid, cid)];
    if (!commands[uid].be_seen) return;
    hits_checked++;
    if (commands[uid].number >= number)
      tb_error($sformatf("ref: back end hit SQ %0d CID %0d numbered %0d (seq %0d) with an abort of kind %0d numbered %0d (seq %0d), which it does not precede",
                         sqid, cid, commands[uid].number, commands[uid].be_seq, kind, number, seq));
  endfunction

  // --------------------------------------------------------------------------
  // Host reads
  // --------------------------------------------------------------------------
  function int find_sq(longint unsigned addr);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (sqs[q].valid && addr >= sqs[q].base && addr < sqs[q].base + 64'(sqs[q].size) * 64)
        return q;
    end
    return -1;
  endfunction

  function void observe_host_ar(int unsigned id, longint unsigned addr, int unsigned len);
    int q;
    reads_out++;
    if (reads_out > 32) tb_error($sformatf("ref: %0d host reads outstanding", reads_out));
    q = find_sq(addr);
    if (q >= 0) begin
      int unsigned entries;
      int unsigned available;
      read_kind[id] = 1;
      entries = (len + 1) / 2;
      available = (sqs[q].tail + sqs[q].size - sqs[q].fetch) % sqs[q].size;
      if (addr != sqs[q].base + 64'(sqs[q].fetch) * 64 || len % 2 != 1 || entries > 8 ||
          entries > available || sqs[q].fetch + entries > sqs[q].size)
        tb_error($sformatf("ref: SQ %0d fetch at %h len %0d, expected slot %0d with at most %0d entries before tail %0d",
                           q, addr, len, sqs[q].fetch, available, sqs[q].tail));
      for (int unsigned i = 0; i < entries; i++) note_fetch(q, addr + 64'(i) * 64);
      sqs[q].fetch = (sqs[q].fetch + entries) % sqs[q].size;
      return;
    end
    if (list_page.exists(addr >> 12)) begin
      read_kind[id] = 2;
      if (addr[2:0] != 0 || len > 2)
        tb_error($sformatf("ref: PRP list read at %h len %0d", addr, len));
      return;
    end
    read_kind[id] = 3;
    data_reads++;
    if (data_reads > data_reads_max) data_reads_max = data_reads;
    if (data_reads > 28) tb_error($sformatf("ref: %0d data reads outstanding, above 28", data_reads));
  endfunction

  function void observe_host_rlast(int unsigned id);
    if (reads_out != 0) reads_out--;
    if (read_kind[id] == 3 && data_reads != 0) data_reads--;
    read_kind[id] = 0;
  endfunction

  function void observe_host_b(longint unsigned seq);
    int unsigned uid;
    if (!burst_uid.exists(seq)) return;
    uid = burst_uid[seq];
    burst_uid.delete(seq);
    if (commands.exists(uid)) begin
      commands[uid].pending_b--;
      commands[uid].last_b_cycle = cycle;
      chunk_pending_b[uid][burst_chunk[seq]]--;
    end
    burst_chunk.delete(seq);
  endfunction

  // --------------------------------------------------------------------------
  // Burst window after a recorded error or mark
  // --------------------------------------------------------------------------
  // Host reads on data and list pages and buffer reads on slots are burst
  // starts of their command. None may start BURST_WINDOW or more cycles after
  // cycle r of the command. The model knows r only as a bound: before the
  // first be_chunk_valid with be_chunk_err, the stop delay after the BAR0
  // write of a stop, or the mark delay after a checkpoint on be_slot or
  // be_done that follows an armed slot or a DELETE_SQ by the arm delay.
  localparam int unsigned BURST_WINDOW = 8;
  localparam int unsigned STOP_DELAY   = 3;
  localparam int unsigned ARM_DELAY    = 8;
  localparam int unsigned MARK_DELAY   = 8;
  localparam int unsigned ABORT_SLOTS  = 4;
  localparam int unsigned ABORT_EXPIRY = 16384;

  typedef enum int {MARK_CHUNK_ERR, MARK_SLOT, MARK_DELETE, MARK_STOP} mark_kind_t;

  typedef struct {
    bit              armed;
    int unsigned     sqid;
    int unsigned     cid;
    bit [15:0]       seq;
    longint unsigned armed_cycle;
  } abort_slot_t;

  longint unsigned mark_cycle[int unsigned];
  mark_kind_t      mark_kind[int unsigned];
  longint unsigned delete_cycle[int unsigned];
  abort_slot_t     abort_slots[ABORT_SLOTS];
  bit [15:0]       newest_seq;
  int unsigned     slot_uid[longint unsigned];
  longint unsigned window_commands;
  longint unsigned window_marked[4];
  longint unsigned window_bursts;
  longint unsigned window_checked;
  longint unsigned window_late;

  function string mark_name(mark_kind_t kind);
    case (kind)
      MARK_CHUNK_ERR: return "first chunk error";
      MARK_SLOT:      return "abort slot mark";
      MARK_DELETE:    return "deletion mark";
      default:        return "stop";
    endcase
  endfunction

  // Keeps the earliest bound of r for the command
  function void set_mark(int unsigned uid, longint unsigned bound, mark_kind_t kind);
    if (mark_cycle.exists(uid) && mark_cycle[uid] <= bound) return;
    if (!mark_cycle.exists(uid)) begin
      window_commands++;
      window_marked[kind]++;
    end
    mark_cycle[uid] = bound;
    mark_kind[uid] = kind;
  endfunction

  function void observe_be_slot(int unsigned ctx, bit [31:0] addr);
    if (!ctx_uid.exists(ctx)) return;
    slot_uid[addr >> 12] = ctx_uid[ctx];
    observe_checkpoint(ctx_uid[ctx]);
  endfunction

  // A returned slot carries no further burst of its command
  function void observe_chunk_taken(int unsigned ctx, bit [31:0] addr);
    if (ctx_uid.exists(ctx) && slot_uid.exists(addr >> 12) && slot_uid[addr >> 12] == ctx_uid[ctx])
      slot_uid.delete(addr >> 12);
  endfunction

  function void observe_done_taken(int unsigned ctx);
    if (ctx_uid.exists(ctx)) observe_checkpoint(ctx_uid[ctx]);
  endfunction

  function void observe_chunk_err(int unsigned ctx);
    int unsigned uid;
    if (!ctx_uid.exists(ctx)) return;
    uid = ctx_uid[ctx];
    set_mark(uid, cycle, MARK_CHUNK_ERR);
  endfunction

  // A handshake on be_slot or be_done of a back-end command is a checkpoint
  function void observe_checkpoint(int unsigned uid);
    if (!commands.exists(uid) || !commands[uid].be_seen) return;
    if (delete_cycle.exists(uid) && cycle >= delete_cycle[uid] + ARM_DELAY)
      set_mark(uid, cycle + MARK_DELAY, MARK_DELETE);
    foreach (abort_slots[s]) begin
      bit [15:0] age;
      bit [15:0] spent;
      if (!abort_slots[s].armed || cycle < abort_slots[s].armed_cycle + ARM_DELAY) continue;
      if (abort_slots[s].sqid != commands[uid].sqid || abort_slots[s].cid != commands[uid].cid) continue;
      age = abort_slots[s].seq - commands[uid].be_seq;
      spent = newest_seq - abort_slots[s].seq;
      // The next number runs ahead of the newest descriptor by the entries
      // in flight, so a slot near its expiry is left unchecked
      if (age == 0 || age >= 16'd32768 || (spent < 16'd32768 && spent > 16'(ABORT_EXPIRY - 2 * NUM_CTX))) continue;
      set_mark(uid, cycle + MARK_DELAY, MARK_SLOT);
    end
  endfunction

  // Writes to ABT_ID and ABT_SEQ of an armed slot are ignored
  function void observe_abort_id(int unsigned slot, int unsigned sqid, int unsigned cid);
    if (abort_slots[slot].armed) return;
    abort_slots[slot].sqid = sqid;
    abort_slots[slot].cid = cid;
  endfunction

  function void observe_abort_seq(int unsigned slot, bit [15:0] seq);
    if (!abort_slots[slot].armed) abort_slots[slot].seq = seq;
  endfunction

  // A slot that left ARMED on its own stays armed here until DISARM, which
  // only keeps checking a target that has no checkpoint left
  function void observe_abort_ctrl(int unsigned slot, bit arm, bit disarm);
    if (disarm) begin
      abort_slots[slot].armed = 1'b0;
      return;
    end
    if (!arm || abort_slots[slot].armed) return;
    abort_slots[slot].armed = 1'b1;
    abort_slots[slot].armed_cycle = cycle;
  endfunction

  function void observe_delete_sq(int unsigned sqid);
    foreach (commands[uid]) begin
      if (!commands[uid].completed && commands[uid].sqid == sqid && !delete_cycle.exists(uid))
        delete_cycle[uid] = cycle;
    end
  endfunction

  // A disable or an abrupt shutdown marks every command in flight at once
  function void observe_stop();
    foreach (commands[uid]) begin
      if (!commands[uid].completed) set_mark(uid, cycle + STOP_DELAY, MARK_STOP);
    end
  endfunction

  function void observe_block_reset();
    entries_fetched = 0;
    number_lag = 0;
    foreach (abort_slots[s]) abort_slots[s].armed = 1'b0;
    delete_cycle.delete();
    slot_uid.delete();
  endfunction

  function void observe_burst_start(bit buffer_port, longint unsigned addr);
    longint unsigned page;
    int unsigned uid;
    string what;
    page = addr >> 12;
    if (buffer_port && slot_uid.exists(page)) begin
      uid = slot_uid[page];
      what = "buffer read";
    end else if (!buffer_port && page_map.exists(page)) begin
      uid = page_map[page].uid;
      what = "host data read";
    end else if (!buffer_port && list_page.exists(page)) begin
      uid = list_page[page];
      what = "PRP list read";
    end else begin
      return;
    end
    window_bursts++;
    if (!mark_cycle.exists(uid)) return;
    window_checked++;
    if (cycle < mark_cycle[uid] + BURST_WINDOW) return;
    window_late++;
    if (commands.exists(uid))
      tb_error($sformatf("ref: %s at %h of SQ %0d CID %0d starts %0d cycles after the bound of r at %0d (%s)",
                         what, addr, commands[uid].sqid, commands[uid].cid, cycle - mark_cycle[uid],
                         mark_cycle[uid], mark_name(mark_kind[uid])));
    else
      tb_error($sformatf("ref: %s at %h of command %0d starts %0d cycles after the bound of r at %0d (%s)", what,
                         addr, uid, cycle - mark_cycle[uid], mark_cycle[uid], mark_name(mark_kind[uid])));
  endfunction

  // --------------------------------------------------------------------------
  // Host writes in posted order
  // --------------------------------------------------------------------------
  function int find_cq(longint unsigned addr);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (cqs[q].valid && addr >= cqs[q].base && addr < cqs[q].base + 64'(cqs[q].size) * 16)
        return q;
    end
    return -1;
  endfunction

  function void observe_host_write(longint unsigned seq, longint unsigned addr,
                                             bit [255:0] data, bit [31:0] strb, bit [1:0] resp,
                                             longint unsigned aw_cycle, bit first_beat);
    int q;
    if (strb == 0) return;
    if (addr >= HOST_MSIX_BASE && addr < HOST_MSIX_BASE + HOST_MSIX_SPAN) begin
      check_msix(addr, data, strb);
      return;
    end
    q = find_cq(addr);
    if (q >= 0) begin
      for (int e = 0; e < 2; e++) begin
        bit [15:0] lanes;
        lanes = strb[16*e+:16];
        if (lanes == 16'hFFFF) check_cqe(q, addr + 16 * e, data[128*e+:128], resp, aw_cycle);
        else if (lanes != 0)
          tb_error($sformatf("ref: partial CQ entry write at %h strobes %h", addr + 16 * e, lanes));
      end
      return;
    end
    check_data(seq, addr, data, strb, resp, first_beat);
  endfunction

  function void check_data(longint unsigned seq, longint unsigned addr, bit [255:0] data,
                                     bit [31:0] strb, bit [1:0] resp, bit first_beat);
    longint unsigned page = addr >> 12;
    int unsigned uid;
    int unsigned chunk;
    if (!page_map.exists(page)) begin
      tb_error($sformatf("ref: host write at %h strobes %h hits no command's data pages", addr, strb));
      return;
    end
    uid = page_map[page].uid;
    for (int i = 0; i < 32; i++) begin
      if (strb[i]) begin
        chunk = (page_map[page].xfer_base + (addr & 64'hFFF) + i) / CHUNK_BYTES;
        break;
      end
    end
    if (first_beat) begin
      burst_uid[seq] = uid;
      burst_chunk[seq] = chunk;
      commands[uid].pending_b++;
      chunk_pending_b[uid][chunk]++;
    end else if (!burst_uid.exists(seq) || burst_uid[seq] != uid || burst_chunk[seq] != chunk) begin
      tb_error($sformatf("ref: host write burst %0d at %h spans two commands or chunks", seq, addr));
    end
    for (int i = 0; i < 32; i++) begin
      if (strb[i]) begin
        int unsigned in_page;
        longint xfer;
        bit [7:0] want;
        in_page = (addr & 64'hFFF) + i;
        if (in_page < page_map[page].low || in_page >= page_map[page].high) begin
          tb_error($sformatf("ref: host write byte %h outside the transfer of SQ %0d CID %0d",
                             addr + i, commands[uid].sqid, commands[uid].cid));
          return;
        end
        if (page_map[page].written[in_page]) begin
          tb_error($sformatf("ref: host byte %h of SQ %0d CID %0d written twice", addr + i,
                             commands[uid].sqid, commands[uid].cid));
          return;
        end
        page_map[page].written[in_page] = 1'b1;
        xfer = page_map[page].xfer_base + in_page;
        commands[uid].bytes_seen++;
        if (xfer / CHUNK_BYTES != chunk)
          tb_error($sformatf("ref: host write burst %0d at %h spans two chunks", seq, addr));
        chunk_bytes[uid][chunk]++;
        if (commands[uid].data_kind == DATA_FLASH) begin
          longint unsigned lba;
          int unsigned offset;
          lba = commands[uid].slba + (xfer >> ns_shift[commands[uid].nsid]);
          offset = xfer & ((1 << ns_shift[commands[uid].nsid]) - 1);
          want = expected_flash(commands[uid].nsid, lba, offset);
          if (flash_is_unknown(commands[uid].nsid, lba, offset)) want = data[8*i+:8];
        end else if (commands[uid].data_kind == DATA_IDENTIFY) begin
          want = identify_byte(commands[uid].identify_cns, commands[uid].nsid, xfer);
        end else begin
          tb_error($sformatf("ref: host write byte %h for SQ %0d CID %0d, which moves no data to the host",
                             addr + i, commands[uid].sqid, commands[uid].cid));
          return;
        end
        if (data[8*i+:8] != want && resp == 2'b00) begin
          tb_error($sformatf("ref: host byte %h (transfer offset %0d) of SQ %0d CID %0d is %h, expected %h",
                             addr + i, xfer, commands[uid].sqid, commands[uid].cid,
                             data[8*i+:8], want));
          return;
        end
        data_bytes_checked++;
      end
    end
  endfunction

  function void check_msix(longint unsigned beat_addr, bit [255:0] data, bit [31:0] strb);
    int vector;
    bit [31:0] value;
    longint unsigned addr;
    int first;
    first = 0;
    while (first < 31 && !strb[first]) first++;
    addr = beat_addr + first;
    vector = -1;
    for (int v = 0; v < NUM_VECTORS; v++) begin
      if (vectors[v].addr == addr) vector = v;
    end
    if (vector < 0) begin
      tb_error($sformatf("ref: MSI-X write at %h matches no programmed vector", addr));
      return;
    end
    if (quiet_all || quiet[vector])
      tb_error($sformatf("ref: MSI-X vector %0d message while the vector or the function is masked", vector));
    if (strb != (32'hF << addr[4:0])) begin
      tb_error($sformatf("ref: MSI-X write at %h has strobes %h, expected one dword", addr, strb));
    end
    value = data[8*addr[4:0]+:32];
    if (value != vectors[vector].data)
      tb_error($sformatf("ref: MSI-X vector %0d data %h, expected %h", vector, value,
                         vectors[vector].data));
    if (vectors[vector].owed == 0 && vectors[vector].unmask_grace) begin
      vectors[vector].unmask_grace = 1'b0;
    end else if (msix_aggregated ? vectors[vector].entries <= vectors[vector].messages :
                                   (vectors[vector].owed == 0 && (msix_exact || unpaired[vector] == 0))) begin
      tb_error($sformatf("ref: MSI-X vector %0d message with no completion entry before it", vector));
    end else if (msix_exact && !msix_aggregated) begin
      vectors[vector].owed--;
    end else begin
      vectors[vector].owed = 0;
    end
    if (unpaired[vector] != 0) unpaired[vector]--;
    vectors[vector].messages++;
  endfunction

  function void check_cqe(int q, longint unsigned addr, bit [127:0] entry, bit [1:0] resp,
                                    longint unsigned aw_cycle);
    bit [31:0]   dw0;
    bit [15:0]   sqhd;
    bit [15:0]   sqid;
    bit [15:0]   cid;
    bit          phase;
    bit [14:0]   status;
    int unsigned key;
    int unsigned uid;
    int unsigned expected_slot;

    dw0 = entry[31:0];
    sqhd = entry[79:64];
    sqid = entry[95:80];
    cid = entry[111:96];
    phase = entry[112];
    status = entry[127:113];

    // Slot, phase and room
    expected_slot = cqs[q].tail;
    if (addr != cqs[q].base + 64'(expected_slot) * 16)
      tb_error($sformatf("ref: CQ %0d entry written at slot %0d, expected slot %0d", q,
                         (addr - cqs[q].base) / 16, expected_slot));
    if (phase != cqs[q].phase)
      tb_error($sformatf("ref: CQ %0d slot %0d phase %0d, expected %0d", q, expected_slot, phase,
                         cqs[q].phase));
    if ((cqs[q].tail + 1) % cqs[q].size == cqs[q].head)
      tb_error($sformatf("ref: CQ %0d entry at slot %0d overwrites an entry the host has not consumed (head %0d)",
                         q, expected_slot, cqs[q].head));
    cqs[q].tail = (cqs[q].tail + 1) % cqs[q].size;
    if (cqs[q].tail == 0) cqs[q].phase = !cqs[q].phase;
    cqs[q].entries++;
    if (cqs[q].ien) begin
      vectors[cqs[q].vector].owed++;
      unpaired[cqs[q].vector]++;
      vectors[cqs[q].vector].entries++;
    end

    completions++;
    if (completions == 1) first_cqe_cycle = cycle;
    last_cqe_cycle = cycle;

    key = key_of(sqid, cid);
    if (!live.exists(key)) begin
      tb_error($sformatf("ref: CQ %0d entry for SQ %0d CID %0d matches no outstanding command", q, sqid, cid));
      return;
    end
    uid = live[key];
    live.delete(key);
    commands[uid].completed = 1'b1;
    commands[uid].complete_cycle = cycle;
    commands[uid].seen_status = status;
    commands[uid].seen_dw0 = dw0;

    if (sqid >= NUM_QUEUES || !sqs[sqid].valid || sqs[sqid].cqid != q)
      tb_error($sformatf("ref: entry for SQ %0d CID %0d posted on CQ %0d", sqid, cid, q));

    // Status
    if (!commands[uid].any_status) begin
      bit ok;
      ok = commands[uid].status_known && status == commands[uid].status;
      foreach (commands[uid].alt_status[i]) if (status == commands[uid].alt_status[i]) ok = 1'b1;
      if (!commands[uid].status_known && commands[uid].alt_status.size() == 0)
        tb_error($sformatf("ref: SQ %0d CID %0d completed (%s) before its status was decided",
                           sqid, cid, status_name(status)));
      else if (!ok)
        tb_error($sformatf("ref: SQ %0d CID %0d status %04h (%s), expected %04h (%s)", sqid, cid,
                           status, status_name(status), commands[uid].status,
                           status_name(commands[uid].status)));
    end
    if (commands[uid].dw0_known && dw0 != commands[uid].dw0)
      tb_error($sformatf("ref: SQ %0d CID %0d DW0 %h, expected %h", sqid, cid, dw0, commands[uid].dw0));

    // Data B responses, back-end done and chunk returns all precede the entry address
    if (commands[uid].pending_b != 0 || (commands[uid].last_b_cycle != 0 && commands[uid].last_b_cycle >= aw_cycle))
      tb_error($sformatf("ref: SQ %0d CID %0d entry address at cycle %0d before the B of its data (%0d bursts open, last B at %0d)",
                         sqid, cid, aw_cycle, commands[uid].pending_b, commands[uid].last_b_cycle));
    if (commands[uid].be_seen) begin
      if (!commands[uid].done_seen || commands[uid].done_cycle >= aw_cycle)
        tb_error($sformatf("ref: SQ %0d CID %0d entry address at cycle %0d before its back-end done", sqid, cid, aw_cycle));
      else if (commands[uid].chunks_returned != commands[uid].done_slots ||
               (commands[uid].chunks_returned != 0 && commands[uid].chunk_cycle >= aw_cycle))
        tb_error($sformatf("ref: SQ %0d CID %0d entry address at cycle %0d with %0d of %0d slots returned (ctx %0d, last return at %0d, done at %0d)",
                           sqid, cid, aw_cycle, commands[uid].chunks_returned, commands[uid].done_slots,
                           commands[uid].be_ctx, commands[uid].chunk_cycle, commands[uid].done_cycle));
      if (ctx_uid.exists(commands[uid].be_ctx) && ctx_uid[commands[uid].be_ctx] == uid)
        ctx_uid.delete(commands[uid].be_ctx);
    end

    // Every data byte lands before the entry
    if (status == ST_SUCCESS && commands[uid].bytes_seen != commands[uid].bytes_expected &&
        commands[uid].data_kind != DATA_NONE)
      tb_error($sformatf("ref: SQ %0d CID %0d entry posted after %0d of %0d data bytes", sqid, cid,
                         commands[uid].bytes_seen, commands[uid].bytes_expected));
    if (status == ST_SUCCESS && commands[uid].to_backend && !commands[uid].be_seen)
      tb_error($sformatf("ref: SQ %0d CID %0d completed with success without reaching the back end",
                         sqid, cid));
    if (commands[uid].hw_path && commands[uid].status_known && !commands[uid].to_backend &&
        commands[uid].be_seen)
      tb_error($sformatf("ref: SQ %0d CID %0d failed a parser check but reached the back end", sqid, cid));

    // Flash contents of a Write
    if (commands[uid].opcode == OPC_WRITE && commands[uid].hw_path) begin
      if (status == ST_SUCCESS) check_flash_write(uid);
      else mark_flash_unknown(uid);
    end

    // Submission head reported
    if (sqid < NUM_QUEUES && sqs[sqid].valid && !sq_head_unknown[sqid]) begin
      int unsigned size;
      int unsigned from;
      int unsigned d_head;
      int unsigned d_tail;
      int unsigned d_last;
      size = sqs[sqid].size;
      from = (commands[uid].slot + 1) % size;
      d_head = (sqhd + size - from) % size;
      d_tail = (sqs[sqid].tail + size - from) % size;
      // Once the host has submitted a full queue of entries behind this one,
      // the consumed head may have lapped it and any position is legal
      if (sqhd >= size ||
          ((sqs[sqid].submitted - commands[uid].sq_index) < longint'(size) && d_head > d_tail))
        tb_error($sformatf("ref: SQ %0d CID %0d (slot %0d) reports SQ head %0d outside %0d..%0d",
                           sqid, cid, commands[uid].slot, sqhd, from, sqs[sqid].tail));
      d_last = (sqs[sqid].tail + size - sqs[sqid].last_head) % size;
      if ((sqhd + size - sqs[sqid].last_head) % size > d_last)
        tb_error($sformatf("ref: SQ %0d head went back from %0d to %0d", sqid,
                           sqs[sqid].last_head, sqhd));
      sqs[sqid].last_head = sqhd;
    end else if (sqid < NUM_QUEUES && sqs[sqid].valid && sqhd < sqs[sqid].size) begin
      sqs[sqid].last_head = sqhd;
    end

    release_pages(uid);
  endfunction

  function void check_flash_write(int unsigned uid);
    int unsigned shift;
    int unsigned bad;
    shift = ns_shift[commands[uid].nsid];
    bad = 0;
    for (int unsigned t = 0; t < commands[uid].length; t++) begin
      longint unsigned lba;
      int unsigned offset;
      bit [7:0] want;
      bit [7:0] got;
      lba = commands[uid].slba + (t >> shift);
      offset = t & ((1 << shift) - 1);
      want = host_pattern(uid, t);
      got = stored_flash(commands[uid].nsid, lba, offset);
      if (got != want && bad < 4) begin
        tb_error($sformatf("ref: flash byte %0d of LBA %0d ns %0d after SQ %0d CID %0d is %h, expected %h",
                           offset, lba, commands[uid].nsid, commands[uid].sqid, commands[uid].cid,
                           got, want));
        bad++;
      end
      flash_image[flash_key(commands[uid].nsid, lba, offset)] = want;
      flash_unknown.delete(flash_key(commands[uid].nsid, lba, offset));
      flash_bytes_checked++;
    end
  endfunction

  function void mark_flash_unknown(int unsigned uid);
    int unsigned shift;
    shift = ns_shift[commands[uid].nsid];
    for (int unsigned t = 0; t < commands[uid].length; t++)
      flash_unknown[flash_key(commands[uid].nsid, commands[uid].slba + (t >> shift),
                              t & ((1 << shift) - 1))] = 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Queries for tests
  // --------------------------------------------------------------------------
  function int unsigned outstanding();
    return live.size();
  endfunction

  function bit is_complete(int unsigned uid);
    return commands.exists(uid) && commands[uid].completed;
  endfunction

  // Every command has one completion, or was allowed to end without one
  function void final_check(bit check_messages);
    tb_info($sformatf("ref: %0d back-end abort hits checked against the fetch order", hits_checked));
    foreach (commands[uid]) begin
      if (!commands[uid].completed && !commands[uid].implicit_ok)
        tb_error($sformatf("ref: SQ %0d CID %0d (submitted at cycle %0d) never completed",
                           commands[uid].sqid, commands[uid].cid, commands[uid].submit_cycle));
    end
    if (check_messages) begin
      for (int v = 0; v < NUM_VECTORS; v++) begin
        if (vectors[v].owed != 0 && !vectors[v].masked)
          tb_error($sformatf("ref: MSI-X vector %0d owes %0d messages at the end", v, vectors[v].owed));
      end
    end
  endfunction

  // Drop finished commands to bound memory in long runs
  function void prune();
    int unsigned done_list[$];
    foreach (commands[uid]) if (commands[uid].completed) done_list.push_back(uid);
    foreach (done_list[i]) commands.delete(done_list[i]);
  endfunction

endclass
