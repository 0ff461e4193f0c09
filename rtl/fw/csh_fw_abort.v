// ============================================================================
// csh_fw_abort.v
// Abort slots and back-end abort requests
// ============================================================================

module csh_fw_abort (
  clk,
  rst_n,
  fw_bus_acc,
  fw_bus_write,
  fw_bus_addr,
  fw_bus_wdata,
  fw_bus_wr,
  fw_abt_hold,
  fw_abt_rdata,
  fw_abt_event,
  fw_abt_all_req,
  fw_abt_sq_pend,
  fetch_seq_next,
  qctx_evt_valid,
  qctx_evt_op,
  qctx_evt_qid,
  cmd_fw_abort_valid,
  cmd_fw_abort_mask,
  cmd_fw_abort_result,
  fw_abort_armed,
  fw_abort_sqid_flat,
  fw_abort_cid_flat,
  fw_abort_seq_flat,
  fw_beabort_valid,
  fw_beabort_ready,
  fw_beabort_kind,
  fw_beabort_sqid,
  fw_beabort_cid,
  fw_beabort_seq,
  fw_befence_pend
);

  `include "csh_params.vh"
  `include "csh_msg.vh"
  `include "csh_apb_map.vh"
  `include "csh_fw_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire fw_bus_acc;
  input wire fw_bus_write;
  input wire [CSH_APB_AW-1:2] fw_bus_addr;
  input wire [CSH_REG_W-1:0] fw_bus_wdata;
  input wire fw_bus_wr;
  output wire fw_abt_hold;
  output wire [CSH_REG_W-1:0] fw_abt_rdata;
  output wire fw_abt_event;
  input wire fw_abt_all_req;
  output wire fw_abt_sq_pend;

  input wire [CSH_SEQ_W-1:0] fetch_seq_next;
  input wire qctx_evt_valid;
  input wire [CSH_QOP_W-1:0] qctx_evt_op;
  input wire [CSH_QID_W-1:0] qctx_evt_qid;
  input wire cmd_fw_abort_valid;
  input wire [CSH_ABORT_SLOTS-1:0] cmd_fw_abort_mask;
  input wire cmd_fw_abort_result;

  output wire [CSH_ABORT_SLOTS-1:0] fw_abort_armed;
  output wire [CSH_ABORT_SLOTS*CSH_QID_W-1:0] fw_abort_sqid_flat;
  output wire [CSH_ABORT_SLOTS*CSH_CID_W-1:0] fw_abort_cid_flat;
  output wire [CSH_ABORT_SLOTS*CSH_SEQ_W-1:0] fw_abort_seq_flat;

  output wire fw_beabort_valid;
  input wire fw_beabort_ready;
  output wire [CSH_ABK_W-1:0] fw_beabort_kind;
  output wire [CSH_QID_W-1:0] fw_beabort_sqid;
  output wire [CSH_CID_W-1:0] fw_beabort_cid;
  output wire [CSH_SEQ_W-1:0] fw_beabort_seq;
  output wire fw_befence_pend;

  localparam SLOTS = CSH_ABORT_SLOTS;
  localparam STATE_W = CSH_APB_ABT_STATE_W;
  localparam QUIET_W = CSH_FW_ABT_QUIET_W;

  localparam [QUIET_W-1:0] QUIET_LOAD = CSH_FW_ABT_QUIET;
  localparam [CSH_SEQ_W-1:0] EXPIRY = CSH_APB_ABT_EXPIRY;
  localparam [CSH_SEQ_W-1:0] FENCE_DIST = CSH_FW_ABT_FENCE_DIST;

  // ----------------------------------------------------------------------------
  // Address decode
  // ----------------------------------------------------------------------------
  wire                        fw_abt_hit = (fw_bus_addr[CSH_APB_AW-1:6] == CSH_APB_ABT_BASE[CSH_APB_AW-1:6]);
  wire [CSH_ABORT_SLOT_W-1:0] fw_abt_bus_slot = fw_bus_addr[4+:CSH_ABORT_SLOT_W];
  wire [                 3:0] fw_abt_bus_reg = {fw_bus_addr[3:2], 2'b00};

  wire                        fw_abt_hit_id = fw_abt_hit && (fw_abt_bus_reg == CSH_APB_ABT_ID);
  wire                        fw_abt_hit_seq = fw_abt_hit && (fw_abt_bus_reg == CSH_APB_ABT_SEQ);
  wire                        fw_abt_hit_ctrl = fw_abt_hit && (fw_abt_bus_reg == CSH_APB_ABT_CTRL);
  wire                        fw_abt_hit_state = fw_abt_hit && (fw_abt_bus_reg == CSH_APB_ABT_STATE);

  wire                        fw_abt_wr_arm = fw_bus_wdata[CSH_APB_ABT_ARM_LSB];
  wire                        fw_abt_wr_disarm = fw_bus_wdata[CSH_APB_ABT_DISARM_LSB];

  // ----------------------------------------------------------------------------
  // Slots
  // ----------------------------------------------------------------------------
  reg  [   SLOTS*STATE_W-1:0] fw_abt_state_q;
  reg  [ SLOTS*CSH_CID_W-1:0] fw_abt_cid_q;
  reg  [ SLOTS*CSH_QID_W-1:0] fw_abt_sqid_q;
  reg  [ SLOTS*CSH_SEQ_W-1:0] fw_abt_seq_q;
  reg  [   SLOTS*QUIET_W-1:0] fw_abt_quiet_q;
  reg  [           SLOTS-1:0] fw_abt_expire_s1;
  reg  [           SLOTS-1:0] fw_abt_pend_q;
  wire [           SLOTS-1:0] fw_abt_armed;
  wire [           SLOTS-1:0] fw_abt_leave;
  wire [           SLOTS-1:0] fw_abt_reach;
  wire [           SLOTS-1:0] fw_abt_quiet;
  wire [           SLOTS-1:0] fw_abt_pend_take;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam [CSH_ABORT_SLOT_W-1:0] SLOT_ID = slot;

      wire [STATE_W-1:0] state = fw_abt_state_q[slot*STATE_W+:STATE_W];

      assign fw_abt_armed[slot] = (state == CSH_APB_ABT_ARMED);
      assign fw_abt_quiet[slot] = (fw_abt_quiet_q[slot*QUIET_W+:QUIET_W] != {QUIET_W{1'b0}});

      wire bus_sel = fw_bus_wr && (fw_abt_bus_slot == SLOT_ID);
      wire disarm = bus_sel && fw_abt_hit_ctrl && fw_abt_wr_disarm;
      wire arm = bus_sel && fw_abt_hit_ctrl && fw_abt_wr_arm && !fw_abt_wr_disarm && !fw_abt_armed[slot];
      wire report = cmd_fw_abort_valid && cmd_fw_abort_mask[slot] && fw_abt_armed[slot] && !disarm;
      wire expire = fw_abt_expire_s1[slot] && fw_abt_armed[slot] && !disarm && !report;

      assign fw_abt_reach[slot] = report || expire;
      assign fw_abt_leave[slot] = fw_abt_armed[slot] && (disarm || report || expire);

      // Expiry check, one cycle behind the counter
      wire [CSH_SEQ_W-1:0] age = fetch_seq_next - fw_abt_seq_q[slot*CSH_SEQ_W+:CSH_SEQ_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fw_abt_state_q[slot*STATE_W+:STATE_W]    <= CSH_APB_ABT_IDLE;
          fw_abt_cid_q[slot*CSH_CID_W+:CSH_CID_W]  <= {CSH_CID_W{1'b0}};
          fw_abt_sqid_q[slot*CSH_QID_W+:CSH_QID_W] <= {CSH_QID_W{1'b0}};
          fw_abt_seq_q[slot*CSH_SEQ_W+:CSH_SEQ_W]  <= {CSH_SEQ_W{1'b0}};
          fw_abt_quiet_q[slot*QUIET_W+:QUIET_W]    <= {QUIET_W{1'b0}};
          fw_abt_expire_s1[slot]                   <= 1'b0;
          fw_abt_pend_q[slot]                      <= 1'b0;
        end else begin
          fw_abt_expire_s1[slot] <= (age > EXPIRY);

          if (bus_sel && fw_abt_hit_id && !fw_abt_armed[slot]) begin
            fw_abt_cid_q[slot*CSH_CID_W+:CSH_CID_W]  <= fw_bus_wdata[CSH_APB_ABT_CID_LSB+:CSH_CID_W];
            fw_abt_sqid_q[slot*CSH_QID_W+:CSH_QID_W] <= fw_bus_wdata[CSH_APB_ABT_SQID_LSB+:CSH_QID_W];
          end

          if (bus_sel && fw_abt_hit_seq && !fw_abt_armed[slot]) begin
            fw_abt_seq_q[slot*CSH_SEQ_W+:CSH_SEQ_W] <= fw_bus_wdata[CSH_APB_ABT_SEQ_LSB+:CSH_SEQ_W];
          end

          if (disarm) begin
            fw_abt_state_q[slot*STATE_W+:STATE_W] <= CSH_APB_ABT_IDLE;
          end else if (arm) begin
            fw_abt_state_q[slot*STATE_W+:STATE_W] <= CSH_APB_ABT_ARMED;
          end else if (report) begin
            fw_abt_state_q[slot*STATE_W+:STATE_W] <= cmd_fw_abort_result ? CSH_APB_ABT_ABORTED : CSH_APB_ABT_COMPLETED;
          end else if (expire) begin
            fw_abt_state_q[slot*STATE_W+:STATE_W] <= CSH_APB_ABT_EXPIRED;
          end

          if (fw_abt_leave[slot]) begin
            fw_abt_quiet_q[slot*QUIET_W+:QUIET_W] <= QUIET_LOAD;
          end else if (fw_abt_quiet[slot]) begin
            fw_abt_quiet_q[slot*QUIET_W+:QUIET_W] <= fw_abt_quiet_q[slot*QUIET_W+:QUIET_W] - 1'b1;
          end

          // The request is only worth sending while the slot still looks
          // for its target
          if (arm) begin
            fw_abt_pend_q[slot] <= 1'b1;
          end else if (fw_abt_leave[slot] || fw_abt_pend_take[slot]) begin
            fw_abt_pend_q[slot] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  assign fw_abort_armed     = fw_abt_armed;
  assign fw_abort_sqid_flat = fw_abt_sqid_q;
  assign fw_abort_cid_flat  = fw_abt_cid_q;
  assign fw_abort_seq_flat  = fw_abt_seq_q;

  // A slot that just left ARMED takes no new ARM until its quiet time ends
  wire [SLOTS-1:0] fw_abt_bus_onehot = {{(SLOTS - 1) {1'b0}}, 1'b1} << fw_abt_bus_slot;

  assign fw_abt_hold = fw_bus_acc && fw_bus_write && fw_abt_hit_ctrl && fw_abt_wr_arm &&
                       |(fw_abt_bus_onehot & fw_abt_quiet & ~fw_abt_armed);

  reg fw_abt_event_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_abt_event_q <= 1'b0;
    end else begin
      fw_abt_event_q <= |fw_abt_reach;
    end
  end

  assign fw_abt_event = fw_abt_event_q;

  // ----------------------------------------------------------------------------
  // Back-end abort requests
  // ----------------------------------------------------------------------------
  wire                           fw_abt_sq_req = qctx_evt_valid && (qctx_evt_op == CSH_QOP_DELETE_START);

  reg                            fw_abt_all_pend_q;
  reg     [       CSH_SEQ_W-1:0] fw_abt_all_seq_q;
  reg                            fw_abt_sq_pend_q;
  reg     [       CSH_QID_W-1:0] fw_abt_sq_qid_q;
  reg     [       CSH_SEQ_W-1:0] fw_abt_sq_seq_q;

  reg                            fw_abt_out_valid_q;
  reg     [       CSH_ABK_W-1:0] fw_abt_out_kind_q;
  reg     [       CSH_QID_W-1:0] fw_abt_out_sqid_q;
  reg     [       CSH_CID_W-1:0] fw_abt_out_cid_q;
  reg     [       CSH_SEQ_W-1:0] fw_abt_out_seq_q;

  reg                            fw_abt_win_open_q;
  reg     [       CSH_SEQ_W-1:0] fw_abt_win_ref_q;
  reg                            fw_abt_fence_pend_q;
  wire    [           SLOTS-1:0] fw_abt_cid_ready;
  wire                           fw_abt_held;

  wire                           fw_abt_out_load = !fw_abt_out_valid_q || fw_beabort_ready;

  // Kind ALL first, then SQ, then a requested fence, then the lowest pending slot
  reg     [           SLOTS-1:0] fw_abt_cid_pick;
  reg     [CSH_ABORT_SLOT_W-1:0] fw_abt_cid_idx;
  integer                        pick;

  always @(*) begin
    fw_abt_cid_pick = {SLOTS{1'b0}};
    fw_abt_cid_idx  = {CSH_ABORT_SLOT_W{1'b0}};
    for (pick = SLOTS - 1; pick >= 0; pick = pick - 1) begin
      if (fw_abt_cid_ready[pick]) begin
        fw_abt_cid_pick = {{(SLOTS - 1) {1'b0}}, 1'b1} << pick;
        fw_abt_cid_idx  = pick[CSH_ABORT_SLOT_W-1:0];
      end
    end
  end

  // A slot request does not enter while its number is more than EXPIRY behind
  // the next number, nor in the cycle after, when the age may have wrapped
  // through zero. The slot expires meanwhile and drops the request.
  genvar young;
  generate
    for (young = 0; young < SLOTS; young = young + 1) begin : g_young
      wire [CSH_SEQ_W-1:0] age = fetch_seq_next - fw_abt_seq_q[young*CSH_SEQ_W+:CSH_SEQ_W];
      assign fw_abt_cid_ready[young] = fw_abt_pend_q[young] && !fw_abt_expire_s1[young] && (age <= EXPIRY);
    end
  endgenerate

  assign fw_abt_held = fw_abt_all_pend_q || fw_abt_sq_pend_q || (|fw_abt_cid_ready);

  wire fw_abt_take_all = fw_abt_out_load && fw_abt_all_pend_q;
  wire fw_abt_take_sq = fw_abt_out_load && !fw_abt_all_pend_q && fw_abt_sq_pend_q;
  // A requested fence goes ahead of slot requests, so firmware that keeps
  // arming slots cannot hold it, and with it the descriptors, back. A slot
  // request behind the fence opens the next window.
  wire fw_abt_take_cid =
      fw_abt_out_load && !fw_abt_all_pend_q && !fw_abt_sq_pend_q && !fw_abt_fence_pend_q && (|fw_abt_cid_ready);
  wire fw_abt_take_fence = fw_abt_out_load && !fw_abt_all_pend_q && !fw_abt_sq_pend_q && fw_abt_fence_pend_q;

  assign fw_abt_pend_take = fw_abt_take_cid ? fw_abt_cid_pick : {SLOTS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_abt_all_pend_q <= 1'b0;
      fw_abt_all_seq_q  <= {CSH_SEQ_W{1'b0}};
      fw_abt_sq_pend_q  <= 1'b0;
      fw_abt_sq_qid_q   <= {CSH_QID_W{1'b0}};
      fw_abt_sq_seq_q   <= {CSH_SEQ_W{1'b0}};
    end else begin
      // A newer ALL covers every command an older one would hit
      if (fw_abt_all_req) begin
        fw_abt_all_pend_q <= 1'b1;
        fw_abt_all_seq_q  <= fetch_seq_next;
      end else if (fw_abt_take_all) begin
        fw_abt_all_pend_q <= 1'b0;
      end

      if (fw_abt_sq_req) begin
        fw_abt_sq_pend_q <= 1'b1;
        fw_abt_sq_qid_q  <= qctx_evt_qid;
        fw_abt_sq_seq_q  <= fetch_seq_next;
      end else if (fw_abt_take_sq) begin
        fw_abt_sq_pend_q <= 1'b0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Fence window
  // ----------------------------------------------------------------------------
  wire [CSH_SEQ_W-1:0] fw_abt_win_age = fetch_seq_next - fw_abt_win_ref_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_abt_win_open_q   <= 1'b0;
      fw_abt_win_ref_q    <= {CSH_SEQ_W{1'b0}};
      fw_abt_fence_pend_q <= 1'b0;
    end else begin
      if (fw_abt_take_fence) begin
        fw_abt_win_open_q <= 1'b0;
      end else if (!fw_abt_win_open_q && fw_abt_held) begin
        fw_abt_win_open_q <= 1'b1;
        fw_abt_win_ref_q  <= fetch_seq_next;
      end

      if (fw_abt_take_fence) begin
        fw_abt_fence_pend_q <= 1'b0;
      end else if (fw_abt_win_open_q && (fw_abt_win_age >= FENCE_DIST)) begin
        fw_abt_fence_pend_q <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_abt_out_valid_q <= 1'b0;
      fw_abt_out_kind_q  <= CSH_ABK_CID;
      fw_abt_out_sqid_q  <= {CSH_QID_W{1'b0}};
      fw_abt_out_cid_q   <= {CSH_CID_W{1'b0}};
      fw_abt_out_seq_q   <= {CSH_SEQ_W{1'b0}};
    end else if (fw_abt_out_load) begin
      fw_abt_out_valid_q <= fw_abt_take_all || fw_abt_take_sq || fw_abt_take_cid || fw_abt_take_fence;
      if (fw_abt_take_all) begin
        fw_abt_out_kind_q <= CSH_ABK_ALL;
        fw_abt_out_sqid_q <= {CSH_QID_W{1'b0}};
        fw_abt_out_cid_q  <= {CSH_CID_W{1'b0}};
        fw_abt_out_seq_q  <= fw_abt_all_seq_q;
      end else if (fw_abt_take_sq) begin
        fw_abt_out_kind_q <= CSH_ABK_SQ;
        fw_abt_out_sqid_q <= fw_abt_sq_qid_q;
        fw_abt_out_cid_q  <= {CSH_CID_W{1'b0}};
        fw_abt_out_seq_q  <= fw_abt_sq_seq_q;
      end else if (fw_abt_take_cid) begin
        fw_abt_out_kind_q <= CSH_ABK_CID;
        fw_abt_out_sqid_q <= fw_abt_sqid_q[fw_abt_cid_idx*CSH_QID_W+:CSH_QID_W];
        fw_abt_out_cid_q  <= fw_abt_cid_q[fw_abt_cid_idx*CSH_CID_W+:CSH_CID_W];
        fw_abt_out_seq_q  <= fw_abt_seq_q[fw_abt_cid_idx*CSH_SEQ_W+:CSH_SEQ_W];
      end else if (fw_abt_take_fence) begin
        fw_abt_out_kind_q <= CSH_ABK_FENCE;
        fw_abt_out_sqid_q <= {CSH_QID_W{1'b0}};
        fw_abt_out_cid_q  <= {CSH_CID_W{1'b0}};
        fw_abt_out_seq_q  <= {CSH_SEQ_W{1'b0}};
      end
    end
  end

  assign fw_abt_sq_pend   = fw_abt_sq_pend_q;
  assign fw_beabort_valid = fw_abt_out_valid_q;
  assign fw_beabort_kind  = fw_abt_out_kind_q;
  assign fw_beabort_sqid  = fw_abt_out_sqid_q;
  assign fw_beabort_cid   = fw_abt_out_cid_q;
  assign fw_beabort_seq   = fw_abt_out_seq_q;

  // Held high until the fence is in the csh_be queue, which tracks it from there
  assign fw_befence_pend  = fw_abt_fence_pend_q || (fw_abt_out_valid_q && (fw_abt_out_kind_q == CSH_ABK_FENCE));

  // ----------------------------------------------------------------------------
  // Read data
  // ----------------------------------------------------------------------------
  reg [CSH_REG_W-1:0] fw_abt_rdata_c;

  always @(*) begin
    fw_abt_rdata_c = {CSH_REG_W{1'b0}};
    if (fw_abt_hit_id) begin
      fw_abt_rdata_c[CSH_APB_ABT_CID_LSB+:CSH_CID_W]  = fw_abt_cid_q[fw_abt_bus_slot*CSH_CID_W+:CSH_CID_W];
      fw_abt_rdata_c[CSH_APB_ABT_SQID_LSB+:CSH_QID_W] = fw_abt_sqid_q[fw_abt_bus_slot*CSH_QID_W+:CSH_QID_W];
    end
    if (fw_abt_hit_seq) begin
      fw_abt_rdata_c[CSH_APB_ABT_SEQ_LSB+:CSH_SEQ_W] = fw_abt_seq_q[fw_abt_bus_slot*CSH_SEQ_W+:CSH_SEQ_W];
    end
    if (fw_abt_hit_state) begin
      fw_abt_rdata_c[CSH_APB_ABT_STATE_LSB+:STATE_W] = fw_abt_state_q[fw_abt_bus_slot*STATE_W+:STATE_W];
    end
  end

  assign fw_abt_rdata = fw_abt_rdata_c;

endmodule
