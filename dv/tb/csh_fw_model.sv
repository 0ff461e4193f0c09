// ============================================================================
// csh_fw_model.sv
// Management firmware model on the APB port
// ============================================================================

`timescale 1ns / 1ps

module csh_fw_model
  import csh_tb_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic fw_irq
);

  csh_tb_rng rng = new("fw_model");

  `include "csh_apb_map.vh"

  localparam int ABORT_SLOTS = 4;

  // --------------------------------------------------------------------------
  // Knobs and state
  // --------------------------------------------------------------------------
  bit          use_irq       = 1;
  int unsigned poll_interval = 8;
  bit          running;
  bit          halted;
  int unsigned active;
  int unsigned generation;
  bit          complete_async = 1;
  // Read a capture before clearing its event bit, so that INFO and ADDR
  // belong to the same error
  bit          capture_before_clear = 0;
  int unsigned mailbox_takes;
  // Cycles of thought before each popped entry is served, drawn up to this
  int unsigned answer_delay_max = 0;
  // Held Asynchronous Event Requests to complete, with the DW0 they carry
  int unsigned events_to_fire = 0;
  bit [31:0]   event_dw0 = 32'h0000_0000;
  longint unsigned events_fired;

  typedef struct {
    int unsigned ctx;
    int unsigned sqid;
    bit [15:0]   seq;
    bit [31:0]   sqe[16];
  } entry_t;

  typedef struct {
    int unsigned     slot;
    entry_t          entry;
    longint unsigned armed_cycle;
  } abort_wait_t;

  entry_t      held_events[$];
  abort_wait_t abort_waits[$];
  bit [31:0]   features[int unsigned];
  bit          dma_returned[int unsigned];
  bit [14:0]   dma_result[int unsigned];
  bit [31:0]   agg_setting;
  bit          fw_cq_valid[NUM_QUEUES];
  bit          fw_sq_valid[NUM_QUEUES];
  int unsigned fw_sq_cq[NUM_QUEUES];
  longint unsigned mailbox_entries;
  longint unsigned events_seen[CSH_APB_EVT_W];
  bit [31:0]   last_dberr_info;
  bit [31:0]   last_dberr_value;
  bit [31:0]   dberr_info_log[$];
  bit [31:0]   dberr_value_log[$];
  bit [31:0]   last_err_info;
  bit          shutdown_pending;
  bit          disable_pending;
  int unsigned abort_wait_limit = 3000;
  int unsigned fw_completions_dropped;
  int unsigned dma_return_count[int unsigned];
  bit [14:0]   dma_first_error[int unsigned];

  typedef struct {
    bit [31:0]       info;
    bit [63:0]       addr;
    longint unsigned at;
  } err_capture_t;

  typedef struct {
    int unsigned     ctx;
    int unsigned     sqid;
    bit [15:0]       cid;
    bit [31:0]       buffer;
    int unsigned     length;
    int unsigned     requests;
    bit [14:0]       status;
    longint unsigned at;
  } download_t;

  err_capture_t err_log[$];
  download_t    downloads[$];

  function automatic void reset_state();
    held_events.delete();
    deferred.delete();
    abort_waits.delete();
    dma_returned.delete();
    dma_result.delete();
    shutdown_pending = 1'b0;
    disable_pending = 1'b0;
    generation++;
  endfunction

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------
  // A halted model issues no more accesses, so a reset leaves no stale ones
  task automatic rd(input bit [11:0] addr, output bit [31:0] data);
    data = 32'h0;
    if (!halted) csh_tb_top.u_apb.read(addr, data);
  endtask

  task automatic wr(input bit [11:0] addr, input bit [31:0] data);
    if (!halted) csh_tb_top.u_apb.write(addr, data);
  endtask

  // --------------------------------------------------------------------------
  // Setup from the test
  // --------------------------------------------------------------------------
  task automatic set_namespace(input int unsigned nsid, input bit active, input int unsigned shift,
                               input longint unsigned size);
    bit [11:0] base;
    base = CSH_APB_NS_BASE + 12'(CSH_APB_NS_STRIDE * (nsid - 1));
    wr(base + CSH_APB_NS_NSZE_LO, size[31:0]);
    wr(base + CSH_APB_NS_NSZE_HI, size[63:32]);
    wr(base + CSH_APB_NS_CFG, (32'(active) << CSH_APB_NS_ACTIVE_LSB) |
                              (32'(shift == 12) << CSH_APB_NS_LBA4K_LSB));
    csh_tb_top.u_ref.set_namespace(nsid, active, shift, size);
    csh_tb_top.u_be.lba_shift[nsid] = shift;
  endtask

  task automatic set_aggregation(input int unsigned qid, input int unsigned threshold,
                                 input int unsigned time_ticks, input bit disable_agg,
                                 output bit [1:0] result);
    agg_setting = (32'(threshold) << CSH_APB_QOP_THR_LSB) | (32'(time_ticks) << CSH_APB_QOP_TIME_LSB) |
                  (32'(disable_agg) << CSH_APB_QOP_CD_LSB);
    queue_op(CSH_APB_QOP_SET_AGG, qid, 64'h0, 0, 32'h0, result);
  endtask

  task automatic enable_events(input bit [31:0] mask);
    wr(CSH_APB_EVT_ENABLE, mask);
  endtask

  task automatic check_id();
    bit [31:0] id;
    rd(CSH_APB_ID, id);
    if (id != CSH_APB_ID_VAL) tb_error($sformatf("firmware: ID register %h, expected %h", id, CSH_APB_ID_VAL));
  endtask

  // --------------------------------------------------------------------------
  // Completion path
  // --------------------------------------------------------------------------
  task automatic complete(input entry_t entry, input bit [14:0] status, input bit [31:0] dw0,
                          input int unsigned dma_count);
    bit [31:0] ctrl;
    csh_tb_top.u_ref.observe_fw_completion(entry.sqid, entry.sqe[0][31:16], status, dw0);
    wr(CSH_APB_FWCPL_CTX, entry.ctx);
    wr(CSH_APB_FWCPL_STATUS, {17'h0, status});
    wr(CSH_APB_FWCPL_DW0, dw0);
    wr(CSH_APB_FWCPL_DW1, 32'h0);
    wr(CSH_APB_FWCPL_NDMA, dma_count);
    wr(CSH_APB_FWCPL_CTRL, 32'h1 << CSH_APB_FWCPL_GO_LSB);
  endtask

  // --------------------------------------------------------------------------
  // Queue primitives
  // --------------------------------------------------------------------------
  task automatic queue_op(input bit [2:0] op, input int unsigned qid, input longint unsigned base,
                          input int unsigned size0, input bit [31:0] attr, output bit [1:0] result);
    bit [31:0] status;
    int unsigned polls;
    wr(CSH_APB_QOP_BASE_LO, base[31:0]);
    wr(CSH_APB_QOP_BASE_HI, base[63:32]);
    wr(CSH_APB_QOP_SIZE, size0);
    wr(CSH_APB_QOP_ATTR, attr);
    wr(CSH_APB_QOP_AGG, agg_setting);
    wr(CSH_APB_QOP_CTRL, (32'(op) << CSH_APB_QOP_OP_LSB) | (32'(qid) << CSH_APB_QOP_QID_LSB) |
                         (32'h1 << CSH_APB_QOP_GO_LSB));
    polls = 0;
    do begin
      rd(CSH_APB_QOP_STATUS, status);
      // A deletion waits for commands of its SQ that firmware holds
      if (status[CSH_APB_QOP_BUSY_LSB] && op == CSH_APB_QOP_DELETE_SQ) take_mailbox(1'b1);
      polls++;
      if (polls > 50000) begin
        tb_error($sformatf("firmware: queue operation %0d on QID %0d still busy", op, qid));
        break;
      end
    end while (status[CSH_APB_QOP_BUSY_LSB] && rst_n && !halted);
    result = status[CSH_APB_QOP_RESULT_LSB+:CSH_APB_QOP_RESULT_W];
    wr(CSH_APB_EVT_STATUS, 32'h1 << CSH_APB_EVT_QOP_DONE);
  endtask

  // --------------------------------------------------------------------------
  // Firmware DMA
  // --------------------------------------------------------------------------
  task automatic dma_to_host(input entry_t entry, input bit [31:0] buffer, input int unsigned bytes,
                             output bit [14:0] result);
    int unsigned polls;
    dma_returned.delete(entry.ctx);
    wr(CSH_APB_FWDMA_CTX, entry.ctx);
    wr(CSH_APB_FWDMA_TOTAL, bytes);
    wr(CSH_APB_FWDMA_CHUNK, 0);
    wr(CSH_APB_FWDMA_BYTES, bytes);
    wr(CSH_APB_FWDMA_BUFADDR, buffer);
    wr(CSH_APB_FWDMA_DIR, {31'h0, CSH_APB_DMA_DIR_TO_HOST});
    wr(CSH_APB_FWDMA_CTRL, 32'h1 << CSH_APB_FWDMA_GO_LSB);
    polls = 0;
    while (!dma_returned.exists(entry.ctx) && rst_n && !halted) begin
      drain_dma_returns();
      polls++;
      if (polls > 20000) begin
        tb_error($sformatf("firmware: DMA request for ctx %0d never returned", entry.ctx));
        result = ST_INTERNAL_ERROR;
        return;
      end
      repeat (4) @(posedge clk);
    end
    result = dma_result.exists(entry.ctx) ? dma_result[entry.ctx] : ST_INTERNAL_ERROR;
  endtask

  task automatic drain_dma_returns();
    bit [31:0] count;
    bit [31:0] ret;
    rd(CSH_APB_FWDMA_RET_COUNT, count);
    for (int unsigned i = 0; i < count[CSH_APB_FWDMA_RET_COUNT_LSB+:CSH_APB_FWDMA_RET_COUNT_W]; i++) begin
      int unsigned ctx;
      rd(CSH_APB_FWDMA_RET, ret);
      wr(CSH_APB_FWDMA_RET_POP, 32'h1 << CSH_APB_FWDMA_RET_POP_LSB);
      ctx = ret[CSH_APB_FWDMA_RET_CTX_LSB+:CSH_APB_FWDMA_RET_CTX_W];
      dma_returned[ctx] = 1'b1;
      dma_result[ctx] = ret[CSH_APB_FWDMA_RET_STATUS_LSB+:CSH_APB_FWDMA_RET_STATUS_W];
      dma_return_count[ctx] = dma_return_count.exists(ctx) ? dma_return_count[ctx] + 1 : 1;
      if (dma_result[ctx] != 0 && !dma_first_error.exists(ctx)) dma_first_error[ctx] = dma_result[ctx];
    end
  endtask

  // A GO written while the previous request is taken, or with 16 outstanding, is ignored
  task automatic wait_dma_go_clear(input int unsigned ctx);
    bit [31:0] ctrl;
    int unsigned polls;
    polls = 0;
    rd(CSH_APB_FWDMA_CTRL, ctrl);
    while (ctrl[CSH_APB_FWDMA_GO_LSB] && rst_n && !halted) begin
      drain_dma_returns();
      polls++;
      if (polls > 20000) begin
        tb_error($sformatf("firmware: FWDMA_CTRL GO stays set while ctx %0d issues requests", ctx));
        break;
      end
      rd(CSH_APB_FWDMA_CTRL, ctrl);
    end
  endtask

  // One request per 4 KiB chunk of the command's data, all issued before any return is awaited
  task automatic dma_move(input entry_t entry, input bit [0:0] dir, input bit [31:0] buffer,
                          input int unsigned total, output bit [14:0] result, output int unsigned requests);
    int unsigned polls;
    dma_return_count[entry.ctx] = 0;
    dma_first_error.delete(entry.ctx);
    requests = (total + PAGE_BYTES - 1) / PAGE_BYTES;
    for (int unsigned chunk = 0; chunk < requests; chunk++) begin
      int unsigned bytes;
      bytes = (total - chunk * PAGE_BYTES > PAGE_BYTES) ? PAGE_BYTES : total - chunk * PAGE_BYTES;
      wr(CSH_APB_FWDMA_CTX, entry.ctx);
      wr(CSH_APB_FWDMA_TOTAL, total);
      wr(CSH_APB_FWDMA_CHUNK, chunk);
      wr(CSH_APB_FWDMA_BYTES, bytes);
      wr(CSH_APB_FWDMA_BUFADDR, buffer + chunk * PAGE_BYTES);
      wr(CSH_APB_FWDMA_DIR, {31'h0, dir});
      wait_dma_go_clear(entry.ctx);
      wr(CSH_APB_FWDMA_CTRL, 32'h1 << CSH_APB_FWDMA_GO_LSB);
    end
    polls = 0;
    while (dma_return_count[entry.ctx] < requests && rst_n && !halted) begin
      drain_dma_returns();
      polls++;
      if (polls > 20000) begin
        tb_error($sformatf("firmware: %0d of %0d DMA requests for ctx %0d returned", dma_return_count[entry.ctx],
                           requests, entry.ctx));
        break;
      end
      repeat (4) @(posedge clk);
    end
    if (dma_return_count[entry.ctx] < requests) result = ST_INTERNAL_ERROR;
    else result = dma_first_error.exists(entry.ctx) ? dma_first_error[entry.ctx] : ST_SUCCESS;
  endtask

  // --------------------------------------------------------------------------
  // Admin command service
  // --------------------------------------------------------------------------
  task automatic serve(input entry_t entry);
    bit [7:0]  opcode;
    bit [31:0] dw10;
    bit [31:0] dw11;
    bit [1:0]  result;
    bit [63:0] prp1;
    opcode = entry.sqe[0][7:0];
    dw10 = entry.sqe[10];
    dw11 = entry.sqe[11];
    prp1 = {entry.sqe[7], entry.sqe[6]};

    // I/O commands that the hardware path does not parse
    if (entry.sqid != 0) begin
      complete(entry, ST_INVALID_OPCODE, 32'h0, 0);
      return;
    end

    case (opcode)
      ADM_CREATE_CQ: begin
        if (!dw11[0]) begin
          complete(entry, ST_INVALID_FIELD, 32'h0, 0);
        end else if (dw10[15:0] == 0 || dw10[15:0] >= NUM_QUEUES) begin
          complete(entry, ST_INVALID_QID, 32'h0, 0);
        end else if (dw10[31:16] == 0 || dw10[31:16] > 16'h0FFF) begin
          complete(entry, ST_INVALID_QSIZE, 32'h0, 0);
        end else if (dw11[31:16] >= NUM_VECTORS) begin
          complete(entry, 15'h4108, 32'h0, 0);
        end else begin
          agg_setting = 32'h0;
          queue_op(CSH_APB_QOP_CREATE_CQ, dw10[15:0], prp1, dw10[31:16],
                   (32'(dw11[31:16]) << CSH_APB_QOP_IV_LSB) | (32'(dw11[1]) << CSH_APB_QOP_IEN_LSB),
                   result);
          if (result == CSH_APB_QOP_OK) fw_cq_valid[dw10[15:0]] = 1'b1;
          complete(entry, (result == CSH_APB_QOP_OK) ? ST_SUCCESS : ST_INVALID_QID, 32'h0, 0);
        end
      end
      ADM_CREATE_SQ: begin
        if (!dw11[0]) begin
          complete(entry, ST_INVALID_FIELD, 32'h0, 0);
        end else if (dw10[15:0] == 0 || dw10[15:0] >= NUM_QUEUES) begin
          complete(entry, ST_INVALID_QID, 32'h0, 0);
        end else if (dw10[31:16] == 0 || dw10[31:16] > 16'h0FFF) begin
          complete(entry, ST_INVALID_QSIZE, 32'h0, 0);
        end else if (dw11[31:16] == 0 || dw11[31:16] >= NUM_QUEUES || !fw_cq_valid[dw11[31:16]]) begin
          complete(entry, 15'h4100, 32'h0, 0);
        end else begin
          queue_op(CSH_APB_QOP_CREATE_SQ, dw10[15:0], prp1, dw10[31:16],
                   (32'(dw11[31:16]) << CSH_APB_QOP_CQID_LSB) | (32'(dw11[2:1]) << CSH_APB_QOP_QPRIO_LSB),
                   result);
          if (result == CSH_APB_QOP_OK) begin
            fw_sq_valid[dw10[15:0]] = 1'b1;
            fw_sq_cq[dw10[15:0]] = dw11[31:16];
          end
          complete(entry, (result == CSH_APB_QOP_OK) ? ST_SUCCESS : ST_INVALID_QID, 32'h0, 0);
        end
      end
      ADM_DELETE_SQ: begin
        if (dw10[15:0] == 0 || dw10[15:0] >= NUM_QUEUES) begin
          complete(entry, ST_INVALID_QID, 32'h0, 0);
        end else begin
          queue_op(CSH_APB_QOP_DELETE_SQ, dw10[15:0], 64'h0, 0, 32'h0, result);
          if (result == CSH_APB_QOP_OK) fw_sq_valid[dw10[15:0]] = 1'b0;
          complete(entry, (result == CSH_APB_QOP_OK) ? ST_SUCCESS : ST_INVALID_QID, 32'h0, 0);
        end
      end
      ADM_DELETE_CQ: begin
        if (dw10[15:0] == 0 || dw10[15:0] >= NUM_QUEUES) begin
          complete(entry, ST_INVALID_QID, 32'h0, 0);
        end else begin
          queue_op(CSH_APB_QOP_DELETE_CQ, dw10[15:0], 64'h0, 0, 32'h0, result);
          if (result == CSH_APB_QOP_OK) fw_cq_valid[dw10[15:0]] = 1'b0;
          if (result == CSH_APB_QOP_OK) complete(entry, ST_SUCCESS, 32'h0, 0);
          else if (fw_cq_valid[dw10[15:0]]) complete(entry, ST_INVALID_QDEL, 32'h0, 0);
          else complete(entry, ST_INVALID_QID, 32'h0, 0);
        end
      end
      ADM_IDENTIFY: begin
        bit [31:0] buffer;
        bit [14:0] dma;
        buffer = BUF_FW_BASE + 32'(entry.ctx) * PAGE_BYTES;
        for (int unsigned i = 0; i < PAGE_BYTES; i++)
          csh_tb_top.u_buf_mem.write_byte(buffer + i, identify_byte(dw10[7:0], entry.sqe[1], i));
        dma_to_host(entry, buffer, PAGE_BYTES, dma);
        complete(entry, dma, 32'h0, 1);
      end
      ADM_SET_FEATURES: begin
        case (dw10[7:0])
          FID_NUM_QUEUES: begin
            features[FID_NUM_QUEUES] = 32'h001F_001F;
            complete(entry, ST_SUCCESS, 32'h001F_001F, 0);
          end
          FID_ARBITRATION: begin
            features[FID_ARBITRATION] = dw11;
            wr(CSH_APB_ARB, dw11);
            complete(entry, ST_SUCCESS, 32'h0, 0);
          end
          FID_INT_COALESCING: begin
            features[FID_INT_COALESCING] = dw11 & 32'hFFFF;
            for (int q = 1; q < NUM_QUEUES; q++) begin
              if (fw_cq_valid[q]) set_aggregation(q, dw11[7:0], dw11[15:8], 1'b0, result);
            end
            complete(entry, ST_SUCCESS, 32'h0, 0);
          end
          default: complete(entry, ST_INVALID_FIELD, 32'h0, 0);
        endcase
      end
      ADM_GET_FEATURES: begin
        if (features.exists(dw10[7:0])) complete(entry, ST_SUCCESS, features[dw10[7:0]], 0);
        else complete(entry, ST_SUCCESS, 32'h0, 0);
      end
      ADM_ABORT: begin
        int slot;
        slot = -1;
        for (int s = 0; s < ABORT_SLOTS; s++) begin
          bit [31:0] state;
          bit busy;
          busy = 1'b0;
          foreach (abort_waits[i]) if (abort_waits[i].slot == s) busy = 1'b1;
          if (!busy && slot < 0) slot = s;
        end
        if (slot < 0) begin
          complete(entry, 15'h4103, 32'h0, 0);
        end else begin
          abort_wait_t waiter;
          bit [11:0] base;
          base = CSH_APB_ABT_BASE + 12'(CSH_APB_ABT_STRIDE * slot);
          wr(base + CSH_APB_ABT_ID, (32'(dw10[15:0]) << CSH_APB_ABT_SQID_LSB) |
                                    (32'(dw10[31:16]) << CSH_APB_ABT_CID_LSB));
          wr(base + CSH_APB_ABT_SEQ, entry.seq);
          wr(base + CSH_APB_ABT_CTRL, 32'h1 << CSH_APB_ABT_ARM_LSB);
          waiter.slot = slot;
          waiter.entry = entry;
          waiter.armed_cycle = cycle;
          abort_waits.push_back(waiter);
        end
      end
      ADM_ASYNC_EVENT: begin
        held_events.push_back(entry);
      end
      // The image lands in the buffer, NUMD + 1 dwords per command
      ADM_FW_DOWNLOAD: begin
        download_t record;
        bit [14:0] dma;
        int unsigned requests;
        record.ctx = entry.ctx;
        record.sqid = entry.sqid;
        record.cid = entry.sqe[0][31:16];
        record.buffer = BUF_FW_IMAGE + 32'(entry.ctx) * 32'h0004_0000;
        record.length = (dw10 + 1) * 4;
        dma_move(entry, CSH_APB_DMA_DIR_FROM_HOST, record.buffer, record.length, dma, requests);
        record.requests = requests;
        record.status = dma;
        record.at = cycle;
        downloads.push_back(record);
        complete(entry, dma, 32'h0, requests);
      end
      default: complete(entry, ST_INVALID_OPCODE, 32'h0, 0);
    endcase
  endtask

  // Finish Abort commands whose slot has resolved
  task automatic poll_aborts();
    abort_wait_t still[$];
    foreach (abort_waits[i]) begin
      bit [31:0] state;
      bit [11:0] base;
      base = CSH_APB_ABT_BASE + 12'(CSH_APB_ABT_STRIDE * abort_waits[i].slot);
      rd(base + CSH_APB_ABT_STATE, state);
      if (state[CSH_APB_ABT_STATE_LSB+:CSH_APB_ABT_STATE_W] != CSH_APB_ABT_ARMED ||
          cycle - abort_waits[i].armed_cycle > abort_wait_limit)
        tb_info($sformatf("firmware: abort slot %0d for SQ %0d CID %0d in state %0d after %0d cycles",
                          abort_waits[i].slot, abort_waits[i].entry.sqe[10][15:0],
                          abort_waits[i].entry.sqe[10][31:16], state[2:0],
                          cycle - abort_waits[i].armed_cycle));
      case (state[CSH_APB_ABT_STATE_LSB+:CSH_APB_ABT_STATE_W])
        // A target already past its completion point leaves the slot armed
        CSH_APB_ABT_ARMED: begin
          if (cycle - abort_waits[i].armed_cycle > abort_wait_limit) begin
            wr(base + CSH_APB_ABT_CTRL, 32'h1 << CSH_APB_ABT_DISARM_LSB);
            complete(abort_waits[i].entry, ST_SUCCESS, 32'h1, 0);
          end else begin
            still.push_back(abort_waits[i]);
          end
        end
        CSH_APB_ABT_ABORTED: begin
          wr(base + CSH_APB_ABT_CTRL, 32'h1 << CSH_APB_ABT_DISARM_LSB);
          complete(abort_waits[i].entry, ST_SUCCESS, 32'h0, 0);
        end
        default: begin
          wr(base + CSH_APB_ABT_CTRL, 32'h1 << CSH_APB_ABT_DISARM_LSB);
          complete(abort_waits[i].entry, ST_SUCCESS, 32'h1, 0);
        end
      endcase
    end
    abort_waits = still;
  endtask

  // --------------------------------------------------------------------------
  // Event loop
  // --------------------------------------------------------------------------
  // Admin entries popped while a deletion waits are served after it
  entry_t deferred[$];

  task automatic take_mailbox(input bit defer_admin);
    bit [31:0] count;
    int unsigned left;
    int unsigned my_take;
    mailbox_takes++;
    my_take = mailbox_takes;
    rd(CSH_APB_MBOX_COUNT, count);
    left = count[CSH_APB_MBOX_COUNT_LSB+:CSH_APB_MBOX_COUNT_W];
    while (left != 0) begin
      entry_t entry;
      bit [31:0] info;
      rd(CSH_APB_MBOX_INFO, info);
      entry.ctx = info[CSH_APB_MBOX_CTX_LSB+:CSH_APB_MBOX_CTX_W];
      entry.sqid = info[CSH_APB_MBOX_SQID_LSB+:CSH_APB_MBOX_SQID_W];
      entry.seq = info[CSH_APB_MBOX_SEQ_LSB+:CSH_APB_MBOX_SEQ_W];
      for (int i = 0; i < 16; i++) rd(CSH_APB_MBOX_SQE + 12'(4 * i), entry.sqe[i]);
      // A stop flushes the reads above, which then return 0
      if (halted) return;
      wr(CSH_APB_MBOX_POP, 32'h1 << CSH_APB_MBOX_POP_LSB);
      mailbox_entries++;
      csh_tb_top.u_ref.observe_mailbox(entry.sqid, entry.sqe);
      if (answer_delay_max != 0) repeat (rng.next() % (answer_delay_max + 1)) @(posedge clk);
      if (defer_admin && entry.sqid == 0) deferred.push_back(entry);
      else serve(entry);
      left--;

      // A deletion served above takes entries itself, so the count is stale
      if (mailbox_takes != my_take) begin
        my_take = mailbox_takes;
        rd(CSH_APB_MBOX_COUNT, count);
        left = count[CSH_APB_MBOX_COUNT_LSB+:CSH_APB_MBOX_COUNT_W];
      end
    end
  endtask

  task automatic service_once();
    bit [31:0] events;
    bit [31:0] clear;
    rd(CSH_APB_EVT_STATUS, events);
    for (int i = 0; i < CSH_APB_EVT_W; i++) if (events[i]) events_seen[i]++;
    clear = events & CSH_APB_EVT_W1C_MASK & ~(32'h1 << CSH_APB_EVT_QOP_DONE);
    if (clear != 0 && !capture_before_clear) wr(CSH_APB_EVT_STATUS, clear);

    if (events[CSH_APB_EVT_DB_ERR]) begin
      rd(CSH_APB_DBERR_INFO, last_dberr_info);
      rd(CSH_APB_DBERR_VALUE, last_dberr_value);
      dberr_info_log.push_back(last_dberr_info);
      dberr_value_log.push_back(last_dberr_value);
    end
    if (events[CSH_APB_EVT_XFER_ERR]) begin
      err_capture_t capture;
      rd(CSH_APB_ERR_INFO, last_err_info);
      rd(CSH_APB_ERR_ADDR_LO, capture.addr[31:0]);
      rd(CSH_APB_ERR_ADDR_HI, capture.addr[63:32]);
      capture.info = last_err_info;
      capture.at = cycle;
      err_log.push_back(capture);
    end
    if (clear != 0 && capture_before_clear) wr(CSH_APB_EVT_STATUS, clear);
    if (events[CSH_APB_EVT_FWCPL_DROP]) fw_completions_dropped++;
    if (events[CSH_APB_EVT_SHN_NORMAL] || events[CSH_APB_EVT_SHN_ABRUPT]) shutdown_pending = 1'b1;
    if (events[CSH_APB_EVT_DISABLING] || events[CSH_APB_EVT_SHN_ABRUPT]) disable_pending = 1'b1;

    while (deferred.size() != 0) serve(deferred.pop_front());
    if (events[CSH_APB_EVT_MBOX]) take_mailbox(1'b0);
    if (events[CSH_APB_EVT_DMA_RET]) drain_dma_returns();
    if (abort_waits.size() != 0) poll_aborts();

    // Events raised by the test complete the oldest held requests
    while (events_to_fire != 0 && held_events.size() != 0 && !disable_pending) begin
      complete(held_events.pop_front(), ST_SUCCESS, event_dw0, 0);
      events_to_fire--;
      events_fired++;
    end

    // Held commands are completed when the controller is disabled
    if (disable_pending) begin
      while (held_events.size() != 0) complete(held_events.pop_front(), ST_ABORT_REQUESTED, 32'h0, 0);
      disable_pending = 1'b0;
    end

    // The block remembers an early acknowledge
    if (shutdown_pending) begin
      wr(CSH_APB_SHN_ACK, 32'h1 << CSH_APB_SHN_ACK_LSB);
      shutdown_pending = 1'b0;
    end
  endtask

  task automatic run();
    int unsigned my_generation;
    my_generation = generation;
    running = 1'b1;
    halted = 1'b0;
    active++;
    while (running && my_generation == generation && !halted) begin
      if (rst_n) service_once();
      if (use_irq) begin
        int unsigned waited;
        waited = 0;
        // Polls now and then as well, so a missed interrupt shows as slowness only
        while (!fw_irq && waited < 2000 && running && my_generation == generation && held_or_idle()) begin
          @(posedge clk);
          waited++;
        end
      end else begin
        repeat (poll_interval) @(posedge clk);
      end
    end
    active--;
  endtask

  // Stop the service loop and wait until it has left
  task automatic stop();
    running = 1'b0;
    halted = 1'b1;
    csh_tb_top.u_apb.port.flush();
    while (active != 0) @(posedge clk);
  endtask

  function automatic bit held_or_idle();
    return abort_waits.size() == 0 && !shutdown_pending && !(events_to_fire != 0 && held_events.size() != 0);
  endfunction

  // --------------------------------------------------------------------------
  // Acknowledge at a chosen cycle
  // --------------------------------------------------------------------------
  // The access phase starts in access_cycle, counted as the cycle variable
  // reads between edges, and the task is called between edges. The master
  // starts the setup phase on the edge after the request is queued, so the
  // request goes in two cycles ahead. This runs with the service loop
  // stopped, which would otherwise share the port.
  task automatic shn_ack_at(input longint unsigned access_cycle, output bit on_time);
    int unsigned ticket;
    while (cycle + 2 < access_cycle) @(negedge clk);
    on_time = cycle + 2 == access_cycle && !csh_tb_top.u_apb.busy && csh_tb_top.u_apb.port.requests.size() == 0;
    ticket = csh_tb_top.u_apb.post(1'b1, CSH_APB_SHN_ACK, 32'h1 << CSH_APB_SHN_ACK_LSB);
    while (!csh_tb_top.u_apb.port.done(ticket)) @(posedge clk);
  endtask

endmodule
