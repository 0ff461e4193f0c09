// ============================================================================
// csh_cmd_props.sv
// Context ownership properties
// ============================================================================

module csh_cmd_props #(
    parameter int NUM_QUEUES = 33,
    parameter int NUM_CTX    = 256,
    parameter int CTX_W      = 8,
    parameter int QID_W      = 6,
    parameter int QPTR_W     = 12,
    parameter int CID_W      = 16,
    parameter int XFER_W     = 19,
    parameter int CHUNK_W    = 6,
    parameter int SQE_W      = 512,
    parameter int MAX_LEN    = 262144,
    parameter int COUNT_W    = 9
) (
    input logic               clk,
    input logic               rst_n,
    input logic               accept,
    input logic [QID_W-1:0]   accept_sqid,
    input logic [CID_W-1:0]   accept_cid,
    input logic [QPTR_W-1:0]  accept_slot,
    input logic               pop,
    input logic               pop_fw,
    input logic [CTX_W-1:0]   pop_ctx,
    input logic               head_valid,
    input logic               disp_valid,
    input logic               disp_ready,
    input logic [CTX_W-1:0]   disp_ctx,
    input logic               disp_fw,
    input logic [XFER_W-1:0]  disp_len,
    input logic [SQE_W-1:0]   disp_sqe,
    input logic               cpl_valid,
    input logic               cpl_ready,
    input logic [CTX_W-1:0]   cpl_ctx,
    input logic [QID_W-1:0]   cpl_sqid,
    input logic [CID_W-1:0]   cpl_cid,
    input logic [QPTR_W-1:0]  cpl_slot,
    input logic               cpl_aborted,
    input logic               cpl_failed,
    input logic               rec_valid,
    input logic [QID_W-1:0]   rec_sqid,
    input logic               free_valid,
    input logic [CTX_W-1:0]   free_ctx,
    input logic [QID_W-1:0]   free_sqid,
    input logic               fetch_valid,
    input logic [QID_W-1:0]   fetch_sqid,
    input logic               slot_valid,
    input logic [CTX_W-1:0]   slot_ctx,
    input logic               done_valid,
    input logic [CTX_W-1:0]   done_ctx,
    input logic               fwdma_valid,
    input logic [CTX_W-1:0]   fwdma_ctx,
    input logic               fwcpl_valid,
    input logic [CTX_W-1:0]   fwcpl_in_ctx,
    input logic               ret_valid,
    input logic [CTX_W-1:0]   ret_ctx,
    input logic               fwcpl_ok,
    input logic [CTX_W-1:0]   fwcpl_ctx,
    input logic               chunk_valid,
    input logic               chunk_ready,
    input logic [CTX_W-1:0]   chunk_ctx,
    input logic [CHUNK_W-1:0] chunk_index,
    input logic [12:0]        chunk_nbytes,
    input logic [XFER_W-1:0]  chunk_total,
    input logic               chunk_skip,
    input logic               chunk_fw,
    input logic               row_read,
    input logic               row_write_alloc,
    input logic [CTX_W-1:0]   row_ctx,
    input logic               row_hw,
    input logic               row_fw,
    input logic               row_done,
    input logic [QID_W-1:0]   row_sqid,
    input logic [CID_W-1:0]   row_cid,
    input logic [QPTR_W-1:0]  row_slot,
    input logic [COUNT_W-1:0] alloc_count
);

  localparam int IDX_W  = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] HW   = 2'd1;
  localparam logic [1:0] FW   = 2'd2;

  // ----------------------------------------------------------------------------
  // Reference owner of each context
  // ----------------------------------------------------------------------------
  // The owner is taken at allocation. The record bit is set once the
  // completion record has left, the dispatch bit once the entry has.
  logic [NUM_CTX*2-1:0] own_q;
  logic [NUM_CTX-1:0]   rec_q;
  logic [NUM_CTX-1:0]   disp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q  <= '0;
      rec_q  <= '0;
      disp_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (pop && (pop_ctx == CTX_W'(c))) begin
          own_q[c*2+:2] <= pop_fw ? FW : HW;
          rec_q[c]      <= 1'b0;
          disp_q[c]     <= 1'b0;
        end else if (free_valid && (free_ctx == CTX_W'(c))) begin
          own_q[c*2+:2] <= FREE;
        end else begin
          if (disp_valid && disp_ready && (disp_ctx == CTX_W'(c))) begin
            disp_q[c] <= 1'b1;
          end
          if (cpl_valid && cpl_ready && (cpl_ctx == CTX_W'(c))) begin
            rec_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  // The unit's count of allocated contexts matches the reference owners
  logic [NUM_CTX-1:0] held;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      held[c] = (own_q[c*2+:2] != FREE);
    end
  end

  a_alloc_count :
  assert property (@(posedge clk) !rst_n || (32'(alloc_count) == $countones(held)));

  // ----------------------------------------------------------------------------
  // Chunk lengths
  // ----------------------------------------------------------------------------
  // Chunk k of a dispatched hardware command covers bytes [4096k, min(4096(k + 1), L))
  logic [NUM_CTX*XFER_W-1:0] len_q;

  always_ff @(posedge clk) begin
    if (disp_valid && disp_ready) begin
      len_q[disp_ctx*XFER_W+:XFER_W] <= disp_len;
    end
  end

  wire [XFER_W-1:0] chunk_start = XFER_W'({chunk_index, 12'h000});
  wire [XFER_W-1:0] chunk_rest  = chunk_total - chunk_start;
  wire              hw_chunk    = rst_n && chunk_valid && !chunk_skip && !chunk_fw &&
                                  (own_q[chunk_ctx*2+:2] == HW) && disp_q[chunk_ctx[IDX_W-1:0]];

  a_chunk_total :
  assert property (@(posedge clk) !hw_chunk || (chunk_total == len_q[chunk_ctx*XFER_W+:XFER_W]));

  a_chunk_inside :
  assert property (@(posedge clk) !hw_chunk || (chunk_start < chunk_total));

  a_chunk_nbytes :
  assert property (@(posedge clk) !hw_chunk ||
      (32'(chunk_nbytes) == ((chunk_rest >= XFER_W'(4096)) ? 32'd4096 : 32'(chunk_rest))));

  c_chunk :
  cover property (@(posedge clk) hw_chunk);

  // ----------------------------------------------------------------------------
  // Reuse
  // ----------------------------------------------------------------------------
  logic [NUM_CTX-1:0] used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else if (pop) begin
      used_q[pop_ctx[IDX_W-1:0]] <= 1'b1;
    end
  end

  c_record :
  cover property (@(posedge clk) rst_n && cpl_valid && cpl_ready);

  c_free :
  cover property (@(posedge clk) rst_n && free_valid);

  c_reuse :
  cover property (@(posedge clk) rst_n && pop && used_q[pop_ctx[IDX_W-1:0]]);

  // ----------------------------------------------------------------------------
  // Frees from the completion engine
  // ----------------------------------------------------------------------------
  // Assumed by the context proof. A context is freed once, after its
  // completion record was taken.
  m_free_recorded :
  assume property (@(posedge clk) !rst_n || !free_valid ||
      (rec_q[free_ctx[IDX_W-1:0]] && (own_q[free_ctx*2+:2] != FREE)));

  // ----------------------------------------------------------------------------
  // Exclusive ownership
  // ----------------------------------------------------------------------------
  a_pop_free :
  assert property (@(posedge clk) !rst_n || !pop || ((32'(pop_ctx) < NUM_CTX) && (own_q[pop_ctx*2+:2] == FREE)));

  a_record_once :
  assert property (@(posedge clk) !rst_n || !cpl_valid ||
      ((own_q[cpl_ctx*2+:2] != FREE) && !rec_q[cpl_ctx[IDX_W-1:0]]));

  a_fwcpl_owner :
  assert property (@(posedge clk) !rst_n || !fwcpl_ok ||
      ((own_q[fwcpl_ctx*2+:2] == FW) && !rec_q[fwcpl_ctx[IDX_W-1:0]]));

  // Firmware can only name a context it was given in the mailbox
  a_fwcpl_after_disp :
  assert property (@(posedge clk) !rst_n || !fwcpl_ok || disp_q[fwcpl_ctx[IDX_W-1:0]]);

  a_disp_owner :
  assert property (@(posedge clk) !rst_n || !disp_valid ||
      ((own_q[disp_ctx*2+:2] == (disp_fw ? FW : HW)) && !disp_q[disp_ctx[IDX_W-1:0]] && !rec_q[disp_ctx[IDX_W-1:0]]));

  // ----------------------------------------------------------------------------
  // Identifiers of each allocation
  // ----------------------------------------------------------------------------
  // Every accepted entry takes the head of the free list in the same cycle,
  // and its record carries the SQID, CID and slot of that entry.
  logic [NUM_CTX*QID_W-1:0]  sqid_q;
  logic [NUM_CTX*CID_W-1:0]  cid_q;
  logic [NUM_CTX*QPTR_W-1:0] slot_q;

  always_ff @(posedge clk) begin
    if (pop) begin
      sqid_q[pop_ctx[IDX_W-1:0]*QID_W+:QID_W]   <= accept_sqid;
      cid_q[pop_ctx[IDX_W-1:0]*CID_W+:CID_W]    <= accept_cid;
      slot_q[pop_ctx[IDX_W-1:0]*QPTR_W+:QPTR_W] <= accept_slot;
    end
  end

  a_accept_pop :
  assert property (@(posedge clk) !rst_n || (accept == pop));

  a_record_sqid :
  assert property (@(posedge clk) !rst_n || !cpl_valid || (cpl_sqid == sqid_q[cpl_ctx[IDX_W-1:0]*QID_W+:QID_W]));

  a_record_cid :
  assert property (@(posedge clk) !rst_n || !cpl_valid || (cpl_cid == cid_q[cpl_ctx[IDX_W-1:0]*CID_W+:CID_W]));

  a_record_slot :
  assert property (@(posedge clk) !rst_n || !cpl_valid ||
      (cpl_slot == slot_q[cpl_ctx[IDX_W-1:0]*QPTR_W+:QPTR_W]));

  // Records of every path
  wire record = rst_n && cpl_valid && cpl_ready;

  c_record_hw :
  cover property (@(posedge clk) record && !cpl_failed && (own_q[cpl_ctx*2+:2] == HW));

  c_record_fw :
  cover property (@(posedge clk) record && (own_q[cpl_ctx*2+:2] == FW));

  c_record_aborted :
  cover property (@(posedge clk) record && cpl_aborted);

  c_record_failed :
  cover property (@(posedge clk) record && cpl_failed && !cpl_aborted);

  // ----------------------------------------------------------------------------
  // Context table rows
  // ----------------------------------------------------------------------------
  // A row is current once the allocation has written it, until the context
  // is allocated again. A row read for an operation on a current row holds
  // the IDs of the allocation and an owner that agrees with the reference.
  logic [NUM_CTX-1:0] row_current_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_current_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (pop && (pop_ctx == CTX_W'(c))) begin
          row_current_q[c] <= 1'b0;
        end else if (row_write_alloc && (row_ctx == CTX_W'(c))) begin
          row_current_q[c] <= 1'b1;
        end
      end
    end
  end

  wire       row_check = rst_n && row_read && row_current_q[row_ctx[IDX_W-1:0]];
  wire [1:0] row_owner = own_q[row_ctx*2+:2];

  a_row_ids :
  assert property (@(posedge clk) !row_check || (row_owner == FREE) ||
      ((row_sqid == sqid_q[row_ctx[IDX_W-1:0]*QID_W+:QID_W]) &&
       (row_cid == cid_q[row_ctx[IDX_W-1:0]*CID_W+:CID_W]) &&
       (row_slot == slot_q[row_ctx[IDX_W-1:0]*QPTR_W+:QPTR_W])));

  a_row_owner :
  assert property (@(posedge clk) !row_check ||
      ((row_owner == HW) && (row_hw || row_done)) ||
      ((row_owner == FW) && (row_fw || row_done)) ||
      ((row_owner == FREE) && row_done));

  a_row_recorded :
  assert property (@(posedge clk) !row_check || !rec_q[row_ctx[IDX_W-1:0]] || row_done);

  c_row_check :
  cover property (@(posedge clk) row_check && (row_owner != FREE));

  // ----------------------------------------------------------------------------
  // Records against accepted SQs
  // ----------------------------------------------------------------------------
  // A record loads into the head stamp only for an SQ with an accepted entry,
  // possibly the one accepted in the same cycle, so the stamp row it reads
  // has been written.
  logic [NUM_QUEUES-1:0] accepted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= '0;
    end else if (accept && (32'(accept_sqid) < NUM_QUEUES)) begin
      accepted_q[accept_sqid[QIDX_W-1:0]] <= 1'b1;
    end
  end

  a_stamp_row_valid :
  assert property (@(posedge clk) !rst_n || !rec_valid ||
      ((32'(rec_sqid) < NUM_QUEUES) &&
       (accepted_q[rec_sqid[QIDX_W-1:0]] || (accept && (accept_sqid == rec_sqid)))));

  // ----------------------------------------------------------------------------
  // Handshakes toward the free list and the PRP walker
  // ----------------------------------------------------------------------------
  // The parser pops only a valid head. A dispatch and a chunk keep valid and
  // the fields the PRP walker reads until they are taken.
  a_pop_head :
  assert property (@(posedge clk) !rst_n || !pop || head_valid);

  logic                 disp_wait_q;
  logic [CTX_W-1:0]     disp_ctx_q;
  logic                 disp_fw_q;
  logic [XFER_W-1:0]    disp_len_q;
  logic [SQE_W-1:0]     disp_sqe_q;
  logic                 chunk_wait_q;
  logic [CTX_W-1:0]     chunk_ctx_q;
  logic [CHUNK_W-1:0]   chunk_index_q;
  logic [12:0]          chunk_nbytes_q;
  logic [XFER_W-1:0]    chunk_total_q;
  logic                 chunk_skip_q;
  logic                 chunk_fw_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_wait_q  <= 1'b0;
      chunk_wait_q <= 1'b0;
    end else begin
      disp_wait_q  <= disp_valid && !disp_ready;
      chunk_wait_q <= chunk_valid && !chunk_ready;
    end
  end

  always_ff @(posedge clk) begin
    disp_ctx_q     <= disp_ctx;
    disp_fw_q      <= disp_fw;
    disp_len_q     <= disp_len;
    disp_sqe_q     <= disp_sqe;
    chunk_ctx_q    <= chunk_ctx;
    chunk_index_q  <= chunk_index;
    chunk_nbytes_q <= chunk_nbytes;
    chunk_total_q  <= chunk_total;
    chunk_skip_q   <= chunk_skip;
    chunk_fw_q     <= chunk_fw;
  end

  a_disp_hold :
  assert property (@(posedge clk) !rst_n || !disp_wait_q ||
      (disp_valid && (disp_ctx == disp_ctx_q) && (disp_fw == disp_fw_q) && (disp_len == disp_len_q) &&
       (disp_sqe == disp_sqe_q)));

  // A hardware command reaches the walker with a length inside the limit.
  // A Flush carries length 0.
  a_disp_len :
  assert property (@(posedge clk) !rst_n || !disp_valid || disp_fw || (32'(disp_len) <= MAX_LEN));

  a_chunk_hold :
  assert property (@(posedge clk) !rst_n || !chunk_wait_q ||
      (chunk_valid && (chunk_ctx == chunk_ctx_q) && (chunk_index == chunk_index_q) &&
       (chunk_nbytes == chunk_nbytes_q) && (chunk_total == chunk_total_q) && (chunk_skip == chunk_skip_q) &&
       (chunk_fw == chunk_fw_q)));

  // ----------------------------------------------------------------------------
  // Inputs from other units
  // ----------------------------------------------------------------------------
  // Assumed by the context proof. The SQ and context numbers that other
  // units hand in lie inside the configured sizes
  // whenever their valid is asserted.
  m_fetch_sqid :
  assume property (@(posedge clk) !rst_n || !fetch_valid || (32'(fetch_sqid) < NUM_QUEUES));

  m_free_sqid :
  assume property (@(posedge clk) !rst_n || !free_valid || (32'(free_sqid) < NUM_QUEUES));

  m_free_ctx :
  assume property (@(posedge clk) !rst_n || !free_valid || (32'(free_ctx) < NUM_CTX));

  m_ret_ctx :
  assume property (@(posedge clk) !rst_n || !ret_valid || (32'(ret_ctx) < NUM_CTX));

  m_slot_ctx :
  assume property (@(posedge clk) !rst_n || !slot_valid || (32'(slot_ctx) < NUM_CTX));

  m_done_ctx :
  assume property (@(posedge clk) !rst_n || !done_valid || (32'(done_ctx) < NUM_CTX));

  m_fwdma_ctx :
  assume property (@(posedge clk) !rst_n || !fwdma_valid || (32'(fwdma_ctx) < NUM_CTX));

  m_fwcpl_ctx :
  assume property (@(posedge clk) !rst_n || !fwcpl_valid || (32'(fwcpl_in_ctx) < NUM_CTX));

endmodule
