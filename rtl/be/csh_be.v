// ============================================================================
// csh_be.v
// Back-end interface queues and skids
// ============================================================================

module csh_be #(
  parameter NUM_QUEUES = 33,
  parameter NUM_CTX    = 256
) (
  clk,
  rst_n,
  be_cmd_valid,
  be_cmd_ready,
  be_cmd_ctx,
  be_cmd_opcode,
  be_cmd_nsid,
  be_cmd_slba,
  be_cmd_nlb,
  be_cmd_fua,
  be_cmd_chunks,
  be_cmd_sqid,
  be_cmd_cid,
  be_cmd_seq,
  be_abort_valid,
  be_abort_ready,
  be_abort_kind,
  be_abort_sqid,
  be_abort_cid,
  be_abort_seq,
  be_slot_valid,
  be_slot_ready,
  be_slot_ctx,
  be_slot_chunk,
  be_slot_addr,
  be_slot_err,
  be_chunk_valid,
  be_chunk_ready,
  be_chunk_ctx,
  be_chunk_chunk,
  be_chunk_addr,
  be_chunk_err,
  be_done_valid,
  be_done_ready,
  be_done_ctx,
  be_done_status,
  be_done_slots,
  prp_bedesc_ready,
  be_tslot_valid,
  be_tslot_ctx,
  be_tslot_chunk,
  be_tslot_addr,
  be_tslot_err,
  be_tdone_valid,
  be_tdone_ctx,
  be_tdone_status,
  be_tdone_slots,
  cmd_bechunk_ready,
  be_tchunk_taken,
  fw_beabort_ready,
  prp_bedesc_valid,
  prp_bedesc_ctx,
  prp_bedesc_opcode,
  prp_bedesc_nsid,
  prp_bedesc_slba,
  prp_bedesc_nlb,
  prp_bedesc_fua,
  prp_bedesc_chunks,
  prp_bedesc_sqid,
  prp_bedesc_cid,
  prp_bedesc_seq,
  be_tslot_ready,
  be_tdone_ready,
  cmd_bechunk_valid,
  cmd_bechunk_ctx,
  cmd_bechunk_chunk,
  cmd_bechunk_addr,
  cmd_bechunk_err,
  fw_beabort_valid,
  fw_beabort_kind,
  fw_beabort_sqid,
  fw_beabort_cid,
  fw_beabort_seq,
  fw_befence_pend
);

  `include "csh_params.vh"
  `include "csh_nvme_defs.vh"
  `include "csh_msg.vh"
  `include "csh_clog2.vh"
  `include "csh_ram_shapes.vh"

  input wire clk;
  input wire rst_n;

  output wire be_cmd_valid;
  input wire be_cmd_ready;
  output wire [CSH_CTX_W-1:0] be_cmd_ctx;
  output wire [CSH_OPC_W-1:0] be_cmd_opcode;
  output wire [CSH_NSID_W-1:0] be_cmd_nsid;
  output wire [CSH_LBA_W-1:0] be_cmd_slba;
  output wire [CSH_NLB_W-1:0] be_cmd_nlb;
  output wire be_cmd_fua;
  output wire [CSH_SLOTCNT_W-1:0] be_cmd_chunks;
  output wire [CSH_QID_W-1:0] be_cmd_sqid;
  output wire [CSH_CID_W-1:0] be_cmd_cid;
  output wire [CSH_SEQ_W-1:0] be_cmd_seq;
  output wire be_abort_valid;
  input wire be_abort_ready;
  output wire [CSH_ABK_W-1:0] be_abort_kind;
  output wire [CSH_QID_W-1:0] be_abort_sqid;
  output wire [CSH_CID_W-1:0] be_abort_cid;
  output wire [CSH_SEQ_W-1:0] be_abort_seq;
  input wire be_slot_valid;
  output wire be_slot_ready;
  input wire [CSH_CTX_W-1:0] be_slot_ctx;
  input wire [CSH_CHUNK_W-1:0] be_slot_chunk;
  input wire [CSH_BUF_AW-1:0] be_slot_addr;
  input wire be_slot_err;
  output wire be_chunk_valid;
  input wire be_chunk_ready;
  output wire [CSH_CTX_W-1:0] be_chunk_ctx;
  output wire [CSH_CHUNK_W-1:0] be_chunk_chunk;
  output wire [CSH_BUF_AW-1:0] be_chunk_addr;
  output wire be_chunk_err;
  input wire be_done_valid;
  output wire be_done_ready;
  input wire [CSH_CTX_W-1:0] be_done_ctx;
  input wire [CSH_STATUS_W-1:0] be_done_status;
  input wire [CSH_SLOTCNT_W-1:0] be_done_slots;

  output wire prp_bedesc_ready;
  output wire be_tslot_valid;
  output wire [CSH_CTX_W-1:0] be_tslot_ctx;
  output wire [CSH_CHUNK_W-1:0] be_tslot_chunk;
  output wire [CSH_BUF_AW-1:0] be_tslot_addr;
  output wire be_tslot_err;
  output wire be_tdone_valid;
  output wire [CSH_CTX_W-1:0] be_tdone_ctx;
  output wire [CSH_STATUS_W-1:0] be_tdone_status;
  output wire [CSH_SLOTCNT_W-1:0] be_tdone_slots;
  output wire cmd_bechunk_ready;
  output wire be_tchunk_taken;
  output wire fw_beabort_ready;

  input wire prp_bedesc_valid;
  input wire [CSH_CTX_W-1:0] prp_bedesc_ctx;
  input wire [CSH_OPC_W-1:0] prp_bedesc_opcode;
  input wire [CSH_NSID_W-1:0] prp_bedesc_nsid;
  input wire [CSH_LBA_W-1:0] prp_bedesc_slba;
  input wire [CSH_NLB_W-1:0] prp_bedesc_nlb;
  input wire prp_bedesc_fua;
  input wire [CSH_SLOTCNT_W-1:0] prp_bedesc_chunks;
  input wire [CSH_QID_W-1:0] prp_bedesc_sqid;
  input wire [CSH_CID_W-1:0] prp_bedesc_cid;
  input wire [CSH_SEQ_W-1:0] prp_bedesc_seq;
  input wire be_tslot_ready;
  input wire be_tdone_ready;
  input wire cmd_bechunk_valid;
  input wire [CSH_CTX_W-1:0] cmd_bechunk_ctx;
  input wire [CSH_CHUNK_W-1:0] cmd_bechunk_chunk;
  input wire [CSH_BUF_AW-1:0] cmd_bechunk_addr;
  input wire cmd_bechunk_err;
  input wire fw_beabort_valid;
  input wire [CSH_ABK_W-1:0] fw_beabort_kind;
  input wire [CSH_QID_W-1:0] fw_beabort_sqid;
  input wire [CSH_CID_W-1:0] fw_beabort_cid;
  input wire [CSH_SEQ_W-1:0] fw_beabort_seq;
  input wire fw_befence_pend;

  // ----------------------------------------------------------------------------
  // Queue sizes and record widths
  // ----------------------------------------------------------------------------
  localparam DESC_DEPTH = 8;
  localparam ABORT_DEPTH = 4;

  localparam DESC_PTR_W = csh_clog2(DESC_DEPTH);
  localparam DESC_CNT_W = csh_clog2(DESC_DEPTH + 1);
  localparam ABORT_CNT_W = csh_clog2(ABORT_DEPTH + 1);

  localparam [DESC_CNT_W-1:0] DESC_FULL = DESC_DEPTH;
  localparam [ABORT_CNT_W-1:0] ABORT_FULL = ABORT_DEPTH;

  localparam DESC_W  = CSH_CTX_W + CSH_OPC_W + CSH_NSID_W + CSH_LBA_W + CSH_NLB_W + 1 + CSH_SLOTCNT_W +
                       CSH_QID_W + CSH_CID_W + CSH_SEQ_W;
  localparam ABORT_W = CSH_ABK_W + CSH_QID_W + CSH_CID_W + CSH_SEQ_W;
  localparam SLOT_W = CSH_CTX_W + CSH_CHUNK_W + CSH_BUF_AW + 1;
  localparam DONE_W = CSH_CTX_W + CSH_STATUS_W + CSH_SLOTCNT_W;

  // ----------------------------------------------------------------------------
  // Port run flag
  // ----------------------------------------------------------------------------
  // Every input ready is gated by this flop rather than by rst_n, so no output
  // depends on rst_n through logic and no transfer is taken in reset or in the
  // first cycle after it.
  reg be_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_run_q <= 1'b0;
    end else begin
      be_run_q <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Descriptor queue
  // ----------------------------------------------------------------------------
  // Descriptors are wide, so they queue in a register file macro. The macro's
  // read register is the output stage: it holds while no read is issued, and a
  // row is read only once its write has completed in an earlier cycle.
  reg  [DESC_PTR_W-1:0] be_desc_wr_ptr_q;
  reg  [DESC_PTR_W-1:0] be_desc_rd_ptr_q;
  reg  [DESC_CNT_W-1:0] be_desc_count_q;
  reg                   be_desc_out_valid_q;
  wire                  be_fence_hold;

  wire                  be_desc_push = prp_bedesc_valid && prp_bedesc_ready;
  wire                  be_desc_pop = be_desc_out_valid_q && be_cmd_ready;
  wire                  be_desc_next = (be_desc_count_q != {DESC_CNT_W{1'b0}}) && !be_fence_hold;
  wire                  be_desc_load = (!be_desc_out_valid_q || be_desc_pop) && be_desc_next;

  wire [    DESC_W-1:0] be_desc_out_data;

  generate
    if ((1 << DESC_PTR_W) != DESC_DEPTH) begin : g_depth_not_power_of_two
      csh_be_desc_depth_not_power_of_two u_error ();
    end
  endgenerate

  assign prp_bedesc_ready = be_run_q && (be_desc_count_q != DESC_FULL);
  assign be_cmd_valid     = be_desc_out_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_desc_wr_ptr_q    <= {DESC_PTR_W{1'b0}};
      be_desc_rd_ptr_q    <= {DESC_PTR_W{1'b0}};
      be_desc_count_q     <= {DESC_CNT_W{1'b0}};
      be_desc_out_valid_q <= 1'b0;
    end else begin
      if (be_desc_push) begin
        be_desc_wr_ptr_q <= be_desc_wr_ptr_q + 1'b1;
      end

      if (be_desc_load) begin
        be_desc_rd_ptr_q <= be_desc_rd_ptr_q + 1'b1;
      end

      if (be_desc_push && !be_desc_load) begin
        be_desc_count_q <= be_desc_count_q + 1'b1;
      end else if (be_desc_load && !be_desc_push) begin
        be_desc_count_q <= be_desc_count_q - 1'b1;
      end

      if (be_desc_load) begin
        be_desc_out_valid_q <= 1'b1;
      end else if (be_desc_pop) begin
        be_desc_out_valid_q <= 1'b0;
      end
    end
  end

  csh_ram_1r1w #(
    .DEPTH(DESC_DEPTH),
    .WIDTH(DESC_W),
    .SHAPE(CSH_SHAPE_RF_32X46)
  ) u_desc_ram (
    .clk(clk),
    .ram_ren(be_desc_load),
    .ram_raddr(be_desc_rd_ptr_q),
    .ram_rdata(be_desc_out_data),
    .ram_wen(be_desc_push),
    .ram_waddr(be_desc_wr_ptr_q),
    .ram_wdata({
      prp_bedesc_ctx,
      prp_bedesc_opcode,
      prp_bedesc_nsid,
      prp_bedesc_slba,
      prp_bedesc_nlb,
      prp_bedesc_fua,
      prp_bedesc_chunks,
      prp_bedesc_sqid,
      prp_bedesc_cid,
      prp_bedesc_seq
    }),
    .ram_wmask({DESC_W{1'b1}})
  );

  assign {be_cmd_ctx,
          be_cmd_opcode,
          be_cmd_nsid,
          be_cmd_slba,
          be_cmd_nlb,
          be_cmd_fua,
          be_cmd_chunks,
          be_cmd_sqid,
          be_cmd_cid,
          be_cmd_seq} = be_desc_out_data;

  // ----------------------------------------------------------------------------
  // Abort queue
  // ----------------------------------------------------------------------------
  wire [ABORT_CNT_W-1:0] be_abort_count;
  wire                   be_abort_room = be_run_q && (be_abort_count != ABORT_FULL);
  wire                   be_abort_in_ready;
  wire [    ABORT_W-1:0] be_abort_out_data;

  assign fw_beabort_ready = be_abort_room;

  csh_fifo #(
    .WIDTH(ABORT_W),
    .DEPTH(ABORT_DEPTH)
  ) u_abort_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (fw_beabort_valid && be_abort_room),
    .in_ready  (be_abort_in_ready),
    .in_data   ({fw_beabort_kind, fw_beabort_sqid, fw_beabort_cid, fw_beabort_seq}),
    .out_valid (be_abort_valid),
    .out_ready (be_abort_ready),
    .out_data  (be_abort_out_data),
    .fifo_count(be_abort_count)
  );

  assign {be_abort_kind, be_abort_sqid, be_abort_cid, be_abort_seq} = be_abort_out_data;

  // ----------------------------------------------------------------------------
  // Fence hold
  // ----------------------------------------------------------------------------
  // No new descriptor is presented from a fence request until the fence has
  // been taken on be_abort, so every descriptor taken before a fence was
  // numbered before its request.
  reg  [ABORT_CNT_W-1:0] be_fence_count_q;

  wire                   be_fence_push = fw_beabort_valid && be_abort_room && (fw_beabort_kind == CSH_ABK_FENCE);
  wire                   be_fence_pop = be_abort_valid && be_abort_ready && (be_abort_kind == CSH_ABK_FENCE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_fence_count_q <= {ABORT_CNT_W{1'b0}};
    end else if (be_fence_push && !be_fence_pop) begin
      be_fence_count_q <= be_fence_count_q + 1'b1;
    end else if (be_fence_pop && !be_fence_push) begin
      be_fence_count_q <= be_fence_count_q - 1'b1;
    end
  end

  assign be_fence_hold = fw_befence_pend || (be_fence_count_q != {ABORT_CNT_W{1'b0}});

  // ----------------------------------------------------------------------------
  // Slot, done and chunk skids
  // ----------------------------------------------------------------------------
  // A skid pushes on its input valid alone, so the valid is gated with the
  // run flag as well as the ready
  wire [SLOT_W-1:0] be_tslot_data;
  wire [DONE_W-1:0] be_tdone_data;
  wire [SLOT_W-1:0] be_chunk_data;
  wire              be_slot_skid_ready;
  wire              be_done_skid_ready;
  wire              be_chunk_skid_ready;

  assign be_slot_ready     = be_run_q && be_slot_skid_ready;
  assign be_done_ready     = be_run_q && be_done_skid_ready;
  assign cmd_bechunk_ready = be_run_q && be_chunk_skid_ready;

  csh_skid #(
    .WIDTH(SLOT_W)
  ) u_slot_skid (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (be_slot_valid && be_run_q),
    .in_ready (be_slot_skid_ready),
    .in_data  ({be_slot_ctx, be_slot_chunk, be_slot_addr, be_slot_err}),
    .out_valid(be_tslot_valid),
    .out_ready(be_tslot_ready),
    .out_data (be_tslot_data)
  );

  assign {be_tslot_ctx, be_tslot_chunk, be_tslot_addr, be_tslot_err} = be_tslot_data;

  csh_skid #(
    .WIDTH(DONE_W)
  ) u_done_skid (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (be_done_valid && be_run_q),
    .in_ready (be_done_skid_ready),
    .in_data  ({be_done_ctx, be_done_status, be_done_slots}),
    .out_valid(be_tdone_valid),
    .out_ready(be_tdone_ready),
    .out_data (be_tdone_data)
  );

  assign {be_tdone_ctx, be_tdone_status, be_tdone_slots} = be_tdone_data;

  csh_skid #(
    .WIDTH(SLOT_W)
  ) u_chunk_skid (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (cmd_bechunk_valid && be_run_q),
    .in_ready (be_chunk_skid_ready),
    .in_data  ({cmd_bechunk_ctx, cmd_bechunk_chunk, cmd_bechunk_addr, cmd_bechunk_err}),
    .out_valid(be_chunk_valid),
    .out_ready(be_chunk_ready),
    .out_data (be_chunk_data)
  );

  assign {be_chunk_ctx, be_chunk_chunk, be_chunk_addr, be_chunk_err} = be_chunk_data;

  assign be_tchunk_taken                                             = be_chunk_valid && be_chunk_ready;

endmodule
