// ============================================================================
// csh_be_model.sv
// Flash back-end model behind the descriptor interface
// ============================================================================

`timescale 1ns / 1ps

module csh_be_model
  import csh_tb_pkg::*;
(
  input  logic        clk,
  input  logic        rst_n,

  input  logic        cmd_valid,
  output logic        cmd_ready = 1'b0,
  input  logic [7:0]  cmd_ctx,
  input  logic [7:0]  cmd_opcode,
  input  logic [31:0] cmd_nsid,
  input  logic [63:0] cmd_slba,
  input  logic [15:0] cmd_nlb,
  input  logic        cmd_fua,
  input  logic [6:0]  cmd_chunks,
  input  logic [5:0]  cmd_sqid,
  input  logic [15:0] cmd_cid,
  input  logic [15:0] cmd_seq,

  input  logic        abort_valid,
  output logic        abort_ready = 1'b0,
  input  logic [1:0]  abort_kind,
  input  logic [5:0]  abort_sqid,
  input  logic [15:0] abort_cid,
  input  logic [15:0] abort_seq,

  output logic        slot_valid = 1'b0,
  input  logic        slot_ready,
  output logic [7:0]  slot_ctx,
  output logic [5:0]  slot_chunk,
  output logic [31:0] slot_addr,
  output logic        slot_err,

  input  logic        chunk_valid,
  output logic        chunk_ready = 1'b0,
  input  logic [7:0]  chunk_ctx,
  input  logic [5:0]  chunk_chunk,
  input  logic [31:0] chunk_addr,
  input  logic        chunk_err,

  output logic        done_valid = 1'b0,
  input  logic        done_ready,
  output logic [7:0]  done_ctx,
  output logic [14:0] done_status,
  output logic [6:0]  done_slots
);

  csh_tb_rng rng = new("be_model");

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  int unsigned latency        = 100;
  int unsigned latency_jitter = 0;
  bit          shuffle        = 1;
  int unsigned early_done_pct = 0;
  int unsigned cmd_gap_pct    = 0;
  int unsigned chunk_gap_pct  = 0;
  int unsigned slot_gap_pct   = 0;
  int unsigned abort_gap_pct  = 0;
  int unsigned done_gap_pct   = 0;
  int unsigned slot_limit     = BUF_SLOTS;
  int unsigned lba_shift[5]   = '{9, 9, 9, 9, 9};
  // Withholds done for every command not aborted, so its context stays held
  bit          hold_done      = 0;
  // Keeps sending the slots of an aborted command, as rule B8 allows
  bit          slots_after_abort = 0;
  // Cycles from an abort hit to the done of the command. Its slots go on
  // meanwhile, so they and the done can reach the block after the arm delay.
  int unsigned abort_answer_delay = 0;
  // Withholds every slot while set
  bit          hold_slots     = 0;

  bit [14:0]   inject_status[int unsigned];
  int          inject_slot_err[int unsigned];
  // Sends only the first k slots and then done with status 0, against rule B10
  int unsigned inject_short_done[int unsigned];

  function automatic int unsigned command_key(int unsigned sqid, int unsigned cid);
    return (sqid << 16) | cid;
  endfunction

  // --------------------------------------------------------------------------
  // Flash contents
  // --------------------------------------------------------------------------

  // Namespace bytes live at (NSID << 52) + byte address. A block is filled
  // from the pattern when it is first written, so a present block is exact.
  function automatic longint unsigned flash_addr(int unsigned nsid, longint unsigned lba,
                                                 int unsigned offset);
    return (longint'(nsid) << 52) + (lba << lba_shift[nsid]) + offset;
  endfunction

  function automatic bit [7:0] flash_read(int unsigned nsid, longint unsigned lba, int unsigned offset);
    longint unsigned addr;
    addr = flash_addr(nsid, lba, offset);
    if (csh_tb_top.flash_store.exists(addr)) return csh_tb_top.flash_store.read_byte(addr);
    return flash_pattern(nsid, lba, offset);
  endfunction

  function automatic void flash_write(int unsigned nsid, longint unsigned lba, int unsigned offset,
                                      bit [7:0] value);
    longint unsigned addr;
    addr = flash_addr(nsid, lba, offset);
    if (!csh_tb_top.flash_store.exists(addr)) begin
      longint unsigned base;
      base = (lba << lba_shift[nsid]) + offset;
      base = base & ~64'hFFF;
      for (int i = 0; i < 4096; i++) begin
        longint unsigned byte_addr;
        byte_addr = base + i;
        csh_tb_top.flash_store.write_byte((longint'(nsid) << 52) + byte_addr,
                                          flash_pattern(nsid, byte_addr >> lba_shift[nsid],
                                                        byte_addr & ((64'h1 << lba_shift[nsid]) - 1)));
      end
    end
    csh_tb_top.flash_store.write_byte(addr, value);
  endfunction

  // --------------------------------------------------------------------------
  // Command and slot records
  // --------------------------------------------------------------------------
  typedef struct {
    bit [7:0]        opcode;
    int unsigned     nsid;
    longint unsigned slba;
    int unsigned     nlb;
    int unsigned     chunks;
    int unsigned     sqid;
    int unsigned     cid;
    bit [15:0]       seq;
    longint unsigned due;
    int unsigned     length;
    int              pending[$];
    int unsigned     slots_sent;
    int unsigned     slots_on_bus;
    bit              aborted;
    longint unsigned answer_at;
    bit              done_queued;
    bit [14:0]       status;
    int              err_chunk;
  } command_t;

  typedef struct {
    bit              busy;
    bit              handed;
    int unsigned     ctx;
    int unsigned     chunk;
    bit [7:0]        opcode;
    int unsigned     nsid;
    longint unsigned slba;
    int unsigned     length;
  } slot_t;

  typedef struct {
    int unsigned ctx;
    bit [14:0]   status;
    int unsigned slots;
  } done_t;

  command_t    commands[int unsigned];
  int unsigned arrival_order[$];
  slot_t       slots[BUF_SLOTS];
  int unsigned free_slots[$];
  done_t       done_queue[$];
  int unsigned slots_busy;
  int unsigned abort_count;
  int unsigned fence_count;
  int unsigned late_answers;
  int unsigned early_done_hits;
  int unsigned quick_slots;
  int unsigned chunk_err_count;
  bit          bus_slot_last;

  // --------------------------------------------------------------------------
  // Abort rule on sequence numbers
  // --------------------------------------------------------------------------
  function automatic bit seq_older(bit [15:0] reference, bit [15:0] candidate);
    bit [15:0] distance;
    distance = reference - candidate;
    return distance >= 1 && distance <= 16'd32767;
  endfunction

  typedef struct {
    bit [1:0]        kind;
    int unsigned     sqid;
    int unsigned     cid;
    bit [15:0]       seq;
    longint          number;
    longint unsigned arrival;
  } abort_t;

  abort_t          recent_aborts[$];
  longint unsigned descriptors_seen;

  // Descriptors behind an abort (interface specification, section 1)
  localparam int unsigned DESC_BEHIND_ABORT = 10;

  function automatic bit abort_hits(abort_t abort, int unsigned sqid, int unsigned cid, bit [15:0] seq);
    bit hit;
    hit = seq_older(abort.seq, seq);
    if (abort.kind == 2'd0) hit = hit && abort.sqid == sqid && abort.cid == cid;
    if (abort.kind == 2'd1) hit = hit && abort.sqid == sqid;
    return hit;
  endfunction

  // An abort stops applying at the first descriptor numbered at or after it,
  // and at the first fence after it. One that would still hit a descriptor
  // beyond the descriptors behind an abort breaks the bound that the block
  // states, and is not applied.
  function automatic void retire_aborts(int unsigned sqid, int unsigned cid, bit [15:0] seq);
    abort_t kept[$];
    foreach (recent_aborts[i]) begin
      if (!seq_older(recent_aborts[i].seq, seq)) continue;
      if (descriptors_seen - recent_aborts[i].arrival > DESC_BEHIND_ABORT &&
          abort_hits(recent_aborts[i], sqid, cid, seq))
        tb_error($sformatf("back end: descriptor seq %0d arrived %0d descriptors after an abort with seq %0d that hits it",
                           seq, descriptors_seen - recent_aborts[i].arrival, recent_aborts[i].seq));
      kept.push_back(recent_aborts[i]);
    end
    recent_aborts = kept;
  endfunction

  function automatic bit abort_applies(abort_t abort, int unsigned sqid, int unsigned cid, bit [15:0] seq);
    return descriptors_seen - abort.arrival <= DESC_BEHIND_ABORT && abort_hits(abort, sqid, cid, seq);
  endfunction

  // A descriptor taken in the cycle of a fence still meets the aborts before
  // it, because take_command runs ahead of apply_abort
  function automatic void apply_fence(int unsigned sqid, int unsigned cid, bit [15:0] seq);
    fence_count++;
    if (sqid != 0 || cid != 0 || seq != 0)
      tb_error($sformatf("back end: fence with SQID %0d CID %0d seq %0d, expected all 0", sqid, cid, seq));
    recent_aborts.delete();
  endfunction

  function automatic void apply_abort(bit [1:0] kind, int unsigned sqid, int unsigned cid,
                                      bit [15:0] seq);
    abort_t abort;
    if (kind == 2'd3) begin
      apply_fence(sqid, cid, seq);
      return;
    end
    abort_count++;
    abort.kind = kind;
    abort.sqid = sqid;
    abort.cid = cid;
    abort.seq = seq;
    abort.number = csh_tb_top.u_ref.abort_number(seq);
    abort.arrival = descriptors_seen;
    // Descriptors may arrive after their abort, so it is kept until the
    // descriptor stream has passed it
    recent_aborts.push_back(abort);
    foreach (commands[ctx]) begin
      bit hit;
      hit = seq_older(seq, commands[ctx].seq);
      if (kind == 2'd0) hit = hit && commands[ctx].sqid == sqid && commands[ctx].cid == cid;
      if (kind == 2'd1) hit = hit && commands[ctx].sqid == sqid;
      if (hit && !commands[ctx].done_queued)
        csh_tb_top.u_ref.check_be_hit(commands[ctx].sqid, commands[ctx].cid, kind, seq, abort.number);
      if (hit && !commands[ctx].done_queued && !commands[ctx].aborted) begin
        commands[ctx].aborted = 1'b1;
        commands[ctx].answer_at = cycle + abort_answer_delay;
        if (abort_answer_delay != 0) late_answers++;
        else if (!slots_after_abort) commands[ctx].pending.delete();
        commands[ctx].status = ST_ABORT_REQUESTED;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Slot selection
  // --------------------------------------------------------------------------
  function automatic void fill_read_slot(int unsigned slot, int unsigned ctx, int unsigned chunk);
    command_t cmd;
    bit [31:0] base;
    int unsigned first;
    int unsigned last;
    cmd = commands[ctx];
    base = BUF_SLOT_BASE + 32'(slot) * CHUNK_BYTES;
    first = chunk * CHUNK_BYTES;
    last = (first + CHUNK_BYTES < cmd.length) ? first + CHUNK_BYTES : cmd.length;
    for (int unsigned t = first; t < last; t++) begin
      longint unsigned lba;
      int unsigned offset;
      lba = cmd.slba + (t >> lba_shift[cmd.nsid]);
      offset = t & ((1 << lba_shift[cmd.nsid]) - 1);
      csh_tb_top.u_buf_mem.write_byte(base + (t - first), flash_read(cmd.nsid, lba, offset));
    end
    for (int unsigned t = last - first; t < CHUNK_BYTES; t++)
      csh_tb_top.u_buf_mem.write_byte(base + t, 8'hBD);
  endfunction

  function automatic void present_slot();
    int unsigned candidates[$];
    int unsigned ctx;
    int unsigned pick;
    int unsigned chunk;
    int unsigned slot;

    slot_valid <= 1'b0;
    if (hold_slots) return;
    if (free_slots.size() == 0 || slots_busy >= slot_limit) return;
    if (slot_gap_pct != 0 && (rng.next() % 100) < slot_gap_pct) return;

    foreach (arrival_order[i]) begin
      int unsigned c;
      c = arrival_order[i];
      if (commands[c].due <= cycle && commands[c].pending.size() != 0) begin
        candidates.push_back(c);
        if (!shuffle) break;
      end
    end
    if (candidates.size() == 0) return;

    ctx = candidates[shuffle ? rng.next() % candidates.size() : 0];
    pick = shuffle ? rng.next() % commands[ctx].pending.size() : 0;
    chunk = commands[ctx].pending[pick];
    commands[ctx].pending.delete(pick);

    slot = free_slots.pop_front();
    slots_busy++;
    slots[slot].busy = 1'b1;
    slots[slot].handed = 1'b0;
    slots[slot].ctx = ctx;
    slots[slot].chunk = chunk;
    slots[slot].opcode = commands[ctx].opcode;
    slots[slot].nsid = commands[ctx].nsid;
    slots[slot].slba = commands[ctx].slba;
    slots[slot].length = commands[ctx].length;

    if (commands[ctx].err_chunk == int'(chunk)) begin
      slot_err <= 1'b1;
    end else begin
      slot_err <= 1'b0;
      if (commands[ctx].opcode == OPC_READ) fill_read_slot(slot, ctx, chunk);
      else csh_tb_top.u_buf_mem.write_byte(BUF_SLOT_BASE + 32'(slot) * CHUNK_BYTES, 8'hEE);
    end

    if (cycle - commands[ctx].due <= 2 && latency == 0) quick_slots++;
    slot_valid <= 1'b1;
    slot_ctx <= 8'(ctx);
    slot_chunk <= 6'(chunk);
    slot_addr <= BUF_SLOT_BASE + 32'(slot) * CHUNK_BYTES;
    commands[ctx].slots_sent++;
    commands[ctx].slots_on_bus++;
    bus_slot_last = (commands[ctx].pending.size() == 0);

    // Done may overtake the last slot while that slot waits at the port
    if (bus_slot_last && early_done_pct != 0 && !hold_done && answered(ctx) && (rng.next() % 100) < early_done_pct)
      queue_done(ctx);
  endfunction

  function automatic bit answered(int unsigned ctx);
    return !commands[ctx].aborted || commands[ctx].answer_at <= cycle;
  endfunction

  function automatic void queue_done(int unsigned ctx);
    done_t d;
    d.ctx = ctx;
    d.status = commands[ctx].status;
    d.slots = commands[ctx].slots_sent;
    commands[ctx].done_queued = 1'b1;
    done_queue.push_back(d);
  endfunction

  // --------------------------------------------------------------------------
  // Chunk return
  // --------------------------------------------------------------------------
  function automatic void take_chunk(bit [7:0] ctx, bit [5:0] chunk, bit [31:0] addr, bit err);
    int unsigned slot;
    if (addr < BUF_SLOT_BASE || addr[11:0] != 0 || ((addr - BUF_SLOT_BASE) >> 12) >= BUF_SLOTS) begin
      tb_error($sformatf("back end: chunk return ctx %0d chunk %0d at unknown buffer address %h",
                         ctx, chunk, addr));
      return;
    end
    slot = (addr - BUF_SLOT_BASE) >> 12;
    if (!slots[slot].busy || !slots[slot].handed) begin
      tb_error($sformatf("back end: chunk return ctx %0d chunk %0d for slot %0d that is not held",
                         ctx, chunk, slot));
      return;
    end
    if (slots[slot].ctx != ctx || slots[slot].chunk != chunk)
      tb_error($sformatf("back end: chunk return ctx %0d chunk %0d names slot %0d given to ctx %0d chunk %0d",
                         ctx, chunk, slot, slots[slot].ctx, slots[slot].chunk));
    if (err) chunk_err_count++;
    csh_tb_top.u_ref.observe_be_chunk(ctx, chunk, err);

    // Write data goes to flash only from a clean chunk
    if (slots[slot].opcode == OPC_WRITE && !err && csh_tb_top.u_buf_mem.writes_pending(addr) != 0)
      tb_error($sformatf("back end: Write chunk ctx %0d chunk %0d returned before its buffer writes have B responses",
                         ctx, chunk));
    if (slots[slot].opcode == OPC_WRITE && !err) begin
      int unsigned first;
      int unsigned last;
      int unsigned shift;
      shift = lba_shift[slots[slot].nsid];
      first = slots[slot].chunk * CHUNK_BYTES;
      last = (first + CHUNK_BYTES < slots[slot].length) ? first + CHUNK_BYTES : slots[slot].length;
      for (int unsigned t = first; t < last; t++) begin
        flash_write(slots[slot].nsid, slots[slot].slba + (t >> shift), t & ((1 << shift) - 1),
                    csh_tb_top.u_buf_mem.read_byte(addr + (t - first)));
      end
    end
    slots[slot].busy = 1'b0;
    slots_busy--;
    free_slots.push_back(slot);
  endfunction

  // --------------------------------------------------------------------------
  // Command arrival
  // --------------------------------------------------------------------------
  function automatic void take_command();
    command_t   cmd;
    int unsigned key;
    int unsigned ctx;
    ctx = cmd_ctx;

    csh_tb_top.u_ref.observe_be_cmd(ctx, cmd_opcode, cmd_nsid, cmd_slba, cmd_nlb, cmd_fua, cmd_chunks,
                                    cmd_sqid, cmd_cid, cmd_seq);

    if (commands.exists(ctx)) begin
      tb_error($sformatf("back end: descriptor for ctx %0d while its previous command has no done", ctx));
      return;
    end
    foreach (slots[i]) begin
      if (slots[i].busy && slots[i].ctx == ctx)
        tb_error($sformatf("back end: descriptor for ctx %0d while slot %0d of its previous command is not returned",
                           ctx, i));
    end

    cmd.opcode = cmd_opcode;
    cmd.nsid = (cmd_nsid >= 1 && cmd_nsid <= 4) ? cmd_nsid : 1;
    cmd.slba = cmd_slba;
    cmd.nlb = cmd_nlb;
    cmd.chunks = cmd_chunks;
    cmd.sqid = cmd_sqid;
    cmd.cid = cmd_cid;
    cmd.seq = cmd_seq;
    cmd.due = cycle + latency + (latency_jitter != 0 ? rng.next() % latency_jitter : 0);
    cmd.length = (cmd_opcode == OPC_FLUSH) ? 0 : (int'(cmd_nlb) + 1) << lba_shift[cmd.nsid];
    cmd.slots_sent = 0;
    cmd.slots_on_bus = 0;
    cmd.aborted = 1'b0;
    cmd.answer_at = 0;
    cmd.done_queued = 1'b0;
    cmd.status = ST_SUCCESS;
    cmd.err_chunk = -1;
    for (int i = 0; i < int'(cmd_chunks); i++) cmd.pending.push_back(i);

    key = command_key(cmd_sqid, cmd_cid);
    if (inject_status.exists(key)) begin
      cmd.status = inject_status[key];
      inject_status.delete(key);
    end
    if (inject_slot_err.exists(key)) begin
      cmd.err_chunk = inject_slot_err[key];
      inject_slot_err.delete(key);
    end
    if (inject_short_done.exists(key)) begin
      while (cmd.pending.size() > inject_short_done[key]) void'(cmd.pending.pop_back());
      inject_short_done.delete(key);
    end
    descriptors_seen++;
    retire_aborts(cmd.sqid, cmd.cid, cmd.seq);
    foreach (recent_aborts[i]) begin
      if (abort_applies(recent_aborts[i], cmd.sqid, cmd.cid, cmd.seq)) begin
        csh_tb_top.u_ref.check_be_hit(cmd.sqid, cmd.cid, recent_aborts[i].kind, recent_aborts[i].seq,
                                      recent_aborts[i].number);
        if (!cmd.aborted && abort_answer_delay != 0) late_answers++;
        cmd.aborted = 1'b1;
        cmd.answer_at = cycle + abort_answer_delay;
        if (abort_answer_delay == 0 && !slots_after_abort) cmd.pending.delete();
        cmd.status = ST_ABORT_REQUESTED;
      end
    end
    commands[ctx] = cmd;
    arrival_order.push_back(ctx);
  endfunction

  function automatic void retire(int unsigned ctx);
    commands.delete(ctx);
    foreach (arrival_order[i]) begin
      if (arrival_order[i] == ctx) begin
        arrival_order.delete(i);
        break;
      end
    end
  endfunction

  // A done for a context with no descriptor, as a back end that kept it across a reset would send
  function automatic void inject_stale_done(int unsigned ctx);
    done_t d;
    d.ctx = ctx;
    d.status = ST_SUCCESS;
    d.slots = 0;
    done_queue.push_back(d);
  endfunction

  // --------------------------------------------------------------------------
  // Channel process
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_ready <= 1'b0;
      abort_ready <= 1'b0;
      chunk_ready <= 1'b0;
      slot_valid <= 1'b0;
      slot_ctx <= '0;
      slot_chunk <= '0;
      slot_addr <= '0;
      slot_err <= 1'b0;
      done_valid <= 1'b0;
      done_ctx <= '0;
      done_status <= '0;
      done_slots <= '0;
      commands.delete();
      arrival_order.delete();
      done_queue.delete();
      recent_aborts.delete();
      free_slots.delete();
      for (int i = 0; i < BUF_SLOTS; i++) begin
        slots[i].busy = 1'b0;
        free_slots.push_back(i);
      end
      slots_busy = 0;
    end else begin

      // Inputs
      if (cmd_valid && cmd_ready) take_command();
      if (abort_valid && abort_ready) apply_abort(abort_kind, abort_sqid, abort_cid, abort_seq);
      if (chunk_valid && chunk_ready) take_chunk(chunk_ctx, chunk_chunk, chunk_addr, chunk_err);

      // Slot handoff
      if (slot_valid && slot_ready) begin
        int unsigned slot;
        slot = (slot_addr - BUF_SLOT_BASE) >> 12;
        slots[slot].handed = 1'b1;
        if (commands.exists(slot_ctx)) commands[slot_ctx].slots_on_bus--;
      end
      if (!slot_valid || slot_ready) present_slot();

      // A late answer drops the slots not yet sent, unless they go on
      if (abort_answer_delay != 0 && !slots_after_abort) begin
        foreach (commands[ctx])
          if (commands[ctx].aborted && commands[ctx].answer_at <= cycle) commands[ctx].pending.delete();
      end

      // Done once every slot is taken, or at the answer to an abort
      foreach (commands[ctx]) begin
        if (!commands[ctx].done_queued && commands[ctx].pending.size() == 0 && answered(ctx) &&
            (commands[ctx].due <= cycle || commands[ctx].aborted) &&
            (!hold_done || commands[ctx].aborted) &&
            (commands[ctx].slots_on_bus == 0 || commands[ctx].aborted))
          queue_done(ctx);
      end

      if (!done_valid || done_ready) begin
        if (done_valid) begin
          if (commands.exists(done_ctx) && commands[done_ctx].slots_on_bus != 0) early_done_hits++;
          csh_tb_top.u_ref.observe_be_done(done_ctx, done_status, done_slots);
          retire(done_ctx);
        end
        done_valid <= 1'b0;
        if (done_queue.size() != 0 && !(done_gap_pct != 0 && (rng.next() % 100) < done_gap_pct)) begin
          done_t d;
          d = done_queue.pop_front();
          done_valid <= 1'b1;
          done_ctx <= 8'(d.ctx);
          done_status <= d.status;
          done_slots <= 7'(d.slots);
        end
      end

      cmd_ready <= !(cmd_gap_pct != 0 && (rng.next() % 100) < cmd_gap_pct);
      abort_ready <= !(abort_gap_pct != 0 && (rng.next() % 100) < abort_gap_pct);
      chunk_ready <= !(chunk_gap_pct != 0 && (rng.next() % 100) < chunk_gap_pct);
    end
  end

endmodule
