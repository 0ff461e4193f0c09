// ============================================================================
// csh_cpl_props.sv
// CQ space, phase and record identity properties
// ============================================================================

module csh_cpl_props #(
    parameter int NUM_QUEUES = 33,
    parameter int NUM_CTX    = 256,
    parameter int QID_W      = 6,
    parameter int CTX_W      = 8,
    parameter int QPTR_W     = 12
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         cq_create,
    input logic [QID_W-1:0]             cq_create_qid,
    input logic                         attr_land,
    input logic [QID_W-1:0]             attr_qid,
    input logic [QPTR_W-1:0]            attr_size,
    input logic                         db_set,
    input logic [QID_W-1:0]             db_qid,
    input logic [QPTR_W-1:0]            db_value,
    input logic                         post,
    input logic [63:0]                  post_addr,
    input logic [127:0]                 post_data,
    input logic [QID_W-1:0]             post_cq,
    input logic                         cqe_valid,
    input logic [127:0]                 cqe_data,
    input logic [CTX_W-1:0]             cqe_ctx,
    input logic                         rec_take,
    input logic [CTX_W-1:0]             rec_ctx,
    input logic [QID_W-1:0]             rec_sqid,
    input logic [15:0]                  rec_cid,
    input logic                         free_valid,
    input logic [CTX_W-1:0]             free_ctx,
    input logic [QID_W-1:0]             free_sqid
);

  // ----------------------------------------------------------------------------
  // Reference CQ tail and phase
  // ----------------------------------------------------------------------------
  // Size is learned when the attribute row lands, tail and phase count the
  // entries claimed since creation, and the head is the last doorbell value
  // that was accepted.
  logic [NUM_QUEUES*QPTR_W-1:0] size_q;
  logic [NUM_QUEUES-1:0]        known_q;
  logic [NUM_QUEUES*QPTR_W-1:0] tail_q;
  logic [NUM_QUEUES-1:0]        phase_q;
  logic [NUM_QUEUES*QPTR_W-1:0] head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_q  <= '0;
      known_q <= '0;
      tail_q  <= '0;
      phase_q <= '1;
      head_q  <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (cq_create && (cq_create_qid == QID_W'(q))) begin
          known_q[q]               <= 1'b0;
          tail_q[q*QPTR_W+:QPTR_W] <= '0;
          phase_q[q]               <= 1'b1;
          head_q[q*QPTR_W+:QPTR_W] <= '0;
        end else begin
          if (db_set && (db_qid == QID_W'(q))) begin
            head_q[q*QPTR_W+:QPTR_W] <= db_value;
          end
          if (attr_land && (attr_qid == QID_W'(q)) && !known_q[q]) begin
            known_q[q]               <= 1'b1;
            size_q[q*QPTR_W+:QPTR_W] <= attr_size;
          end
          if (post && (post_cq == QID_W'(q))) begin
            if (tail_q[q*QPTR_W+:QPTR_W] == size_q[q*QPTR_W+:QPTR_W]) begin
              tail_q[q*QPTR_W+:QPTR_W] <= '0;
              phase_q[q]               <= !phase_q[q];
            end else begin
              tail_q[q*QPTR_W+:QPTR_W] <= tail_q[q*QPTR_W+:QPTR_W] + 1'b1;
            end
          end
        end
      end
    end
  end

  wire [QPTR_W-1:0] post_size = size_q[post_cq*QPTR_W+:QPTR_W];
  wire [QPTR_W-1:0] post_tail = tail_q[post_cq*QPTR_W+:QPTR_W];
  wire [QPTR_W-1:0] post_head = head_q[post_cq*QPTR_W+:QPTR_W];
  wire [QPTR_W-1:0] post_next = (post_tail == post_size) ? '0 : post_tail + 1'b1;

  // ----------------------------------------------------------------------------
  // CQ space and phase
  // ----------------------------------------------------------------------------
  a_cq_known :
  assert property (@(posedge clk) !rst_n || !post || known_q[post_cq]);

  a_cq_not_full :
  assert property (@(posedge clk) !rst_n || !post || (post_next != post_head));

  a_cq_phase :
  assert property (@(posedge clk) !rst_n || !post || (post_data[112] == phase_q[post_cq]));

  // Entry offset inside the CQ page, for queues that fit in one page
  a_cq_slot :
  assert property (@(posedge clk) !rst_n || !post || (post_size > QPTR_W'(255)) ||
      (post_addr[11:4] == post_tail[7:0]));

  // ----------------------------------------------------------------------------
  // Records: one free each, entry carries its own IDs
  // ----------------------------------------------------------------------------
  logic [NUM_CTX-1:0]       held_q;
  logic [NUM_CTX*QID_W-1:0] sqid_q;
  logic [NUM_CTX*16-1:0]    cid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      sqid_q <= '0;
      cid_q  <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (rec_take && (rec_ctx == CTX_W'(c))) begin
          held_q[c]              <= 1'b1;
          sqid_q[c*QID_W+:QID_W] <= rec_sqid;
          cid_q[c*16+:16]        <= rec_cid;
        end else if (free_valid && (free_ctx == CTX_W'(c))) begin
          held_q[c] <= 1'b0;
        end
      end
    end
  end

  a_free_once :
  assert property (@(posedge clk) !rst_n || !free_valid || held_q[free_ctx]);

  a_free_sqid :
  assert property (@(posedge clk) !rst_n || !free_valid || (free_sqid == sqid_q[free_ctx*QID_W+:QID_W]));

  a_entry_held :
  assert property (@(posedge clk) !rst_n || !cqe_valid || held_q[cqe_ctx]);

  a_entry_ids :
  assert property (@(posedge clk) !rst_n || !cqe_valid ||
      ((cqe_data[80+:16] == 16'(sqid_q[cqe_ctx*QID_W+:QID_W])) &&
       (cqe_data[96+:16] == cid_q[cqe_ctx*16+:16])));

endmodule
