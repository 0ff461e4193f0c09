// ============================================================================
// csh_be_chk.sv
// Checker bound into csh_be
// ============================================================================

module csh_be_chk #(
    parameter int NUM_CTX = 256
) (
    input logic        clk,
    input logic        rst_n,

    // Back-end ports
    input logic        be_cmd_valid,
    input logic        be_cmd_ready,
    input logic [7:0]  be_cmd_ctx,
    input logic [6:0]  be_cmd_chunks,
    input logic [15:0] be_cmd_cid,
    input logic [15:0] be_cmd_seq,
    input logic        be_abort_valid,
    input logic        be_abort_ready,
    input logic [1:0]  be_abort_kind,
    input logic [5:0]  be_abort_sqid,
    input logic [15:0] be_abort_cid,
    input logic [15:0] be_abort_seq,
    input logic        be_slot_valid,
    input logic        be_slot_ready,
    input logic [7:0]  be_slot_ctx,
    input logic [5:0]  be_slot_chunk,
    input logic [31:0] be_slot_addr,
    input logic        be_slot_err,
    input logic        be_chunk_valid,
    input logic        be_chunk_ready,
    input logic [7:0]  be_chunk_ctx,
    input logic [5:0]  be_chunk_chunk,
    input logic [31:0] be_chunk_addr,
    input logic        be_chunk_err,
    input logic        be_done_valid,
    input logic        be_done_ready,
    input logic [7:0]  be_done_ctx,
    input logic [14:0] be_done_status,
    input logic [6:0]  be_done_slots,

    // Internal ports
    input logic        prp_bedesc_valid,
    input logic        prp_bedesc_ready,
    input logic [7:0]  prp_bedesc_ctx,
    input logic [6:0]  prp_bedesc_chunks,
    input logic [15:0] prp_bedesc_cid,
    input logic [15:0] prp_bedesc_seq,
    input logic        fw_beabort_valid,
    input logic        fw_beabort_ready,
    input logic [1:0]  fw_beabort_kind,
    input logic [15:0] fw_beabort_seq,
    input logic        fw_befence_pend,
    input logic        be_tslot_valid,
    input logic        be_tslot_ready,
    input logic [7:0]  be_tslot_ctx,
    input logic [5:0]  be_tslot_chunk,
    input logic [31:0] be_tslot_addr,
    input logic        be_tslot_err,
    input logic        be_tdone_valid,
    input logic        be_tdone_ready,
    input logic [7:0]  be_tdone_ctx,
    input logic [14:0] be_tdone_status,
    input logic [6:0]  be_tdone_slots,
    input logic        cmd_bechunk_valid,
    input logic        cmd_bechunk_ready,
    input logic [7:0]  cmd_bechunk_ctx,
    input logic [5:0]  cmd_bechunk_chunk,
    input logic [31:0] cmd_bechunk_addr,
    input logic        cmd_bechunk_err
);

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  csh_vr_chk #(.WIDTH(8 + 7 + 16 + 16)) u_cmd_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(be_cmd_valid),
      .ready(be_cmd_ready),
      .data ({be_cmd_ctx, be_cmd_chunks, be_cmd_cid, be_cmd_seq})
  );

  csh_vr_chk #(.WIDTH(2 + 6 + 16 + 16)) u_abort_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(be_abort_valid),
      .ready(be_abort_ready),
      .data ({be_abort_kind, be_abort_sqid, be_abort_cid, be_abort_seq})
  );

  csh_vr_chk #(.WIDTH(8 + 6 + 32 + 1)) u_slot_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(be_slot_valid),
      .ready(be_slot_ready),
      .data ({be_slot_ctx, be_slot_chunk, be_slot_addr, be_slot_err})
  );

  csh_vr_chk #(.WIDTH(8 + 6 + 32 + 1)) u_chunk_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(be_chunk_valid),
      .ready(be_chunk_ready),
      .data ({be_chunk_ctx, be_chunk_chunk, be_chunk_addr, be_chunk_err})
  );

  csh_vr_chk #(.WIDTH(8 + 15 + 7)) u_done_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(be_done_valid),
      .ready(be_done_ready),
      .data ({be_done_ctx, be_done_status, be_done_slots})
  );

  csh_vr_chk #(.WIDTH(8 + 7)) u_bedesc_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(prp_bedesc_valid),
      .ready(prp_bedesc_ready),
      .data ({prp_bedesc_ctx, prp_bedesc_chunks})
  );

  csh_vr_chk #(.WIDTH(2 + 16)) u_beabort_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fw_beabort_valid),
      .ready(fw_beabort_ready),
      .data ({fw_beabort_kind, fw_beabort_seq})
  );

  csh_vr_chk #(.WIDTH(8 + 6 + 32 + 1)) u_tslot_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(be_tslot_valid),
      .ready(be_tslot_ready),
      .data ({be_tslot_ctx, be_tslot_chunk, be_tslot_addr, be_tslot_err})
  );

  csh_vr_chk #(.WIDTH(8 + 15 + 7)) u_tdone_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(be_tdone_valid),
      .ready(be_tdone_ready),
      .data ({be_tdone_ctx, be_tdone_status, be_tdone_slots})
  );

  csh_vr_chk #(.WIDTH(8 + 6 + 32 + 1)) u_bechunk_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_bechunk_valid),
      .ready(cmd_bechunk_ready),
      .data ({cmd_bechunk_ctx, cmd_bechunk_chunk, cmd_bechunk_addr, cmd_bechunk_err})
  );

  // ----------------------------------------------------------------------------
  // Descriptor queue order and occupancy
  // ----------------------------------------------------------------------------
  localparam int DESC_HOLD = 9;

  logic [46:0] desc_model[$];

  wire desc_push = prp_bedesc_valid && prp_bedesc_ready;
  wire desc_pop  = be_cmd_valid && be_cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_model.delete();
    end else begin
      if (desc_pop && (desc_model.size() > 0)) void'(desc_model.pop_front());
      if (desc_push) desc_model.push_back({prp_bedesc_ctx, prp_bedesc_chunks, prp_bedesc_cid, prp_bedesc_seq});
    end
  end

  a_desc_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   be_cmd_valid |-> (desc_model.size() > 0) &&
                                    (desc_model[0] == {be_cmd_ctx, be_cmd_chunks, be_cmd_cid, be_cmd_seq}))
  else $error("csh_be_chk: descriptor out of order, lost or changed");

  a_desc_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) desc_model.size() <= DESC_HOLD)
  else $error("csh_be_chk: descriptor queue holds %0d entries", desc_model.size());

  // Readies rise in the second cycle after reset
  logic out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  a_desc_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_of_reset && (desc_model.size() < 2) |-> prp_bedesc_ready)
  else $error("csh_be_chk: descriptor queue refuses while nearly empty");

  // ----------------------------------------------------------------------------
  // Back-end obligations
  // ----------------------------------------------------------------------------
  // A context is live at the back end from its descriptor to its done. A done
  // may be taken while the command's last slot is still presented, so that
  // slot keeps the context open until it is taken.
  logic [NUM_CTX-1:0] live;
  logic [NUM_CTX-1:0] closing;
  logic [6:0]         chunks [NUM_CTX];
  logic [6:0]         slots  [NUM_CTX];

  wire cmd_take  = be_cmd_valid && be_cmd_ready;
  wire slot_take = be_slot_valid && be_slot_ready;
  wire done_take = be_done_valid && be_done_ready;

  wire done_with_slot = done_take && be_slot_valid && (be_slot_ctx == be_done_ctx) && !slot_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live    <= '0;
      closing <= '0;
    end else begin
      if (slot_take) closing[be_slot_ctx] <= 1'b0;
      if (done_take) live[be_done_ctx] <= 1'b0;
      if (done_with_slot) closing[be_done_ctx] <= 1'b1;
      if (cmd_take) live[be_cmd_ctx] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      chunks[be_cmd_ctx] <= be_cmd_chunks;
      slots[be_cmd_ctx]  <= '0;
    end
    if (slot_take && !(cmd_take && (be_cmd_ctx == be_slot_ctx))) begin
      slots[be_slot_ctx] <= slots[be_slot_ctx] + 1'b1;
    end
  end

  a_cmd_context_free :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_take |-> !live[be_cmd_ctx] ||
                   (done_take && (be_done_ctx == be_cmd_ctx)))
  else $error("csh_be_chk: descriptor for context %0d still live at the back end", be_cmd_ctx);

  a_slot_after_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) be_slot_valid |-> live[be_slot_ctx] || closing[be_slot_ctx])
  else $error("csh_be_chk: slot for context %0d with no live descriptor", be_slot_ctx);

  a_slot_in_command :
  assert property (@(posedge clk) disable iff (!rst_n)
                   be_slot_valid && (live[be_slot_ctx] || closing[be_slot_ctx]) |->
                   ({1'b0, be_slot_chunk} < chunks[be_slot_ctx]))
  else $error("csh_be_chk: slot chunk %0d beyond the command", be_slot_chunk);

  a_slot_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) be_slot_valid |-> (be_slot_addr[11:0] == 12'h000))
  else $error("csh_be_chk: slot address %h not 4 KiB aligned", be_slot_addr);

  a_done_for_live :
  assert property (@(posedge clk) disable iff (!rst_n) be_done_valid |-> live[be_done_ctx])
  else $error("csh_be_chk: done for context %0d with no live descriptor", be_done_ctx);

  a_done_counts_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
                   done_take && live[be_done_ctx] |->
                   (be_done_slots == slots[be_done_ctx] +
                    7'(be_slot_valid && (be_slot_ctx == be_done_ctx))))
  else $error("csh_be_chk: done reports %0d slots, %0d were sent", be_done_slots, slots[be_done_ctx]);

  a_chunk_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) be_chunk_valid |-> (be_chunk_addr[11:0] == 12'h000))
  else $error("csh_be_chk: chunk address %h not 4 KiB aligned", be_chunk_addr);

  a_fence_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   be_abort_valid && (be_abort_kind == 2'd3) |->
                   (be_abort_sqid == '0) && (be_abort_cid == '0) && (be_abort_seq == '0))
  else $error("csh_be_chk: fence names a queue, command or number");

  // Fence hold
  logic [2:0] fence_count;
  logic       fence_hold_q;
  logic       cmd_valid_q;
  logic       cmd_taken_q;
  logic       cmd_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_count  <= '0;
      fence_hold_q <= 1'b0;
      cmd_valid_q  <= 1'b0;
      cmd_taken_q  <= 1'b0;
    end else begin
      fence_count <= fence_count + 3'(fw_beabort_valid && fw_beabort_ready && (fw_beabort_kind == 2'd3)) -
                     3'(be_abort_valid && be_abort_ready && (be_abort_kind == 2'd3));
      fence_hold_q <= fw_befence_pend || (fence_count != '0);
      cmd_valid_q  <= be_cmd_valid;
      cmd_taken_q  <= be_cmd_valid && be_cmd_ready;
    end
  end

  assign cmd_new = be_cmd_valid && (!cmd_valid_q || cmd_taken_q);

  a_no_descriptor_in_fence :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_new |-> !fence_hold_q)
  else $error("csh_be_chk: descriptor %h presented between a fence request and its handshake", be_cmd_seq);

  a_fence_count :
  assert property (@(posedge clk) disable iff (!rst_n) fence_count <= 3'd4)
  else $error("csh_be_chk: more fences than abort queue places");

  a_no_accept_in_reset :
  assert property (@(posedge clk)
                   !rst_n |-> !be_slot_ready && !be_done_ready && !prp_bedesc_ready && !fw_beabort_ready &&
                              !cmd_bechunk_ready)
  else $error("csh_be_chk: a ready is high in reset");

  // ----------------------------------------------------------------------------
  // Cover points
  // ----------------------------------------------------------------------------
  c_desc_full : cover property (@(posedge clk) disable iff (!rst_n) prp_bedesc_valid && !prp_bedesc_ready);
  c_abort_full : cover property (@(posedge clk) disable iff (!rst_n) fw_beabort_valid && !fw_beabort_ready);
  c_fence_held : cover property (@(posedge clk) disable iff (!rst_n) be_abort_valid && !be_abort_ready &&
                                 (be_abort_kind == 2'd3) && !be_cmd_valid);
  c_slot_held : cover property (@(posedge clk) disable iff (!rst_n) be_slot_valid && !be_slot_ready);
  c_done_with_err_slot : cover property (@(posedge clk) disable iff (!rst_n) slot_take && be_slot_err);

endmodule
