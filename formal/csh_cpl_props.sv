// ============================================================================
// csh_cpl_props.sv
// CQ space, phase, SQ head and record properties
// ============================================================================

module csh_cpl_props #(
    parameter int NUM_QUEUES = 33,
    parameter int NUM_CTX    = 256,
    parameter int QID_W      = 6,
    parameter int CTX_W      = 8,
    parameter int QPTR_W     = 12,
    parameter int BASE_W     = 52
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  cq_create,
    input logic [QID_W-1:0]      evt_qid,
    input logic [NUM_QUEUES-1:0] sq_deleting,
    input logic                  ctrl_stop,
    input logic                  attr_land,
    input logic [QID_W-1:0]      attr_qid,
    input logic [QPTR_W-1:0]     attr_size,
    input logic [BASE_W-1:0]     attr_base,
    input logic                  sq_land,
    input logic [QID_W-1:0]      sq_land_qid,
    input logic [QPTR_W-1:0]     sq_land_size,
    input logic [QID_W-1:0]      sq_land_cqid,
    input logic                  rec_valid,
    input logic                  rec_ready,
    input logic [CTX_W-1:0]      rec_ctx,
    input logic [QID_W-1:0]      rec_sqid,
    input logic [15:0]           rec_cid,
    input logic [14:0]           rec_status,
    input logic [63:0]           rec_dw,
    input logic [QPTR_W-1:0]     rec_stamp,
    input logic                  free_valid,
    input logic [CTX_W-1:0]      free_ctx,
    input logic [QID_W-1:0]      free_sqid,
    input logic                  cqe_valid,
    input logic                  cqe_ready,
    input logic [127:0]          cqe_data,
    input logic [CTX_W-1:0]      cqe_ctx,
    input logic                  done_valid,
    input logic                  done_ok,
    input logic                  valid_s1,
    input logic                  db_s1,
    input logic [QID_W-1:0]      qid_s1,
    input logic                  post_s1,
    input logic [QID_W-1:0]      sq_s1,
    input logic [CTX_W-1:0]      row_lhead_s1,
    input logic [CTX_W-1:0]      row_ltail_s1,
    input logic [QPTR_W-1:0]     row_head_s1,
    input logic [QID_W-1:0]      row_cqid_s1,
    input logic [QPTR_W-1:0]     row_size_s1,
    input logic                  valid_s2,
    input logic                  held_s2,
    input logic                  post_s2,
    input logic                  impl_s2,
    input logic                  db_s2,
    input logic                  gone_s2,
    input logic [QID_W-1:0]      sq_s2,
    input logic [QID_W-1:0]      cq_s2,
    input logic [CTX_W-1:0]      ctx_s2,
    input logic [QPTR_W-1:0]     value_s2,
    input logic                  last_s2,
    input logic [CTX_W-1:0]      link_s2,
    input logic                  fresh_s2,
    input logic [QPTR_W-1:0]     cqrow_tail_s2,
    input logic                  cqrow_phase_s2,
    input logic [QPTR_W-1:0]     cqrow_head_s2,
    input logic [QPTR_W-1:0]     attr_size_s2,
    input logic                  park_s2,
    input logic                  push,
    input logic [63:0]           push_addr,
    input logic [127:0]          push_data,
    input logic [NUM_QUEUES-1:0] list_valid,
    input logic [NUM_QUEUES-1:0] sq_busy,
    input logic [NUM_QUEUES-1:0] cq_busy,
    input logic [NUM_QUEUES-1:0] cq_parked
);

  localparam int CNT_W = CTX_W + 1;

  // ----------------------------------------------------------------------------
  // Reference CQ
  // ----------------------------------------------------------------------------
  // Size and base are taken from the attribute row that is accepted, tail and
  // phase count the entries written since creation, and the head is the last
  // doorbell value that was accepted.
  logic [NUM_QUEUES*QPTR_W-1:0] cq_size_q;
  logic [NUM_QUEUES*BASE_W-1:0] cq_base_q;
  logic [NUM_QUEUES-1:0]        cq_known_q;
  logic [NUM_QUEUES*QPTR_W-1:0] cq_tail_q;
  logic [NUM_QUEUES-1:0]        cq_phase_q;
  logic [NUM_QUEUES*QPTR_W-1:0] cq_head_q;
  logic [NUM_QUEUES*2-1:0]      cq_laps_q;
  logic [NUM_QUEUES-1:0]        cq_held_back_q;

  wire [QPTR_W-1:0] s2_size = cq_size_q[cq_s2*QPTR_W+:QPTR_W];
  wire [QPTR_W-1:0] s2_tail = cq_tail_q[cq_s2*QPTR_W+:QPTR_W];
  wire [QPTR_W-1:0] s2_head = cq_head_q[cq_s2*QPTR_W+:QPTR_W];
  wire [BASE_W-1:0] s2_base = cq_base_q[cq_s2*BASE_W+:BASE_W];
  wire [QPTR_W-1:0] s2_next = (s2_tail == s2_size) ? '0 : s2_tail + 1'b1;

  // A doorbell value is accepted when it lies on the ring from the head to
  // the tail, tail included, or when the CQ was gone when it was taken.
  wire [QPTR_W:0] ring      = {1'b0, s2_size} + 1'b1;
  wire [QPTR_W:0] db_used   = (s2_tail >= s2_head) ? {1'b0, s2_tail - s2_head} :
                              {1'b0, s2_tail} + ring - {1'b0, s2_head};
  wire [QPTR_W:0] db_step   = (value_s2 >= s2_head) ? {1'b0, value_s2 - s2_head} :
                              {1'b0, value_s2} + ring - {1'b0, s2_head};
  wire            db_expect = gone_s2 || (db_step <= db_used);

  wire post   = push && !impl_s2;
  wire db_set = db_s2 && !gone_s2 && db_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_size_q      <= '0;
      cq_base_q      <= '0;
      cq_known_q     <= '0;
      cq_tail_q      <= '0;
      cq_phase_q     <= '1;
      cq_head_q      <= '0;
      cq_laps_q      <= '0;
      cq_held_back_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (cq_create && (evt_qid == QID_W'(q))) begin
          cq_known_q[q]               <= 1'b0;
          cq_tail_q[q*QPTR_W+:QPTR_W] <= '0;
          cq_phase_q[q]               <= 1'b1;
          cq_head_q[q*QPTR_W+:QPTR_W] <= '0;
          cq_laps_q[q*2+:2]           <= '0;
          cq_held_back_q[q]           <= 1'b0;
        end else begin
          if (attr_land && (attr_qid == QID_W'(q))) begin
            cq_known_q[q]               <= 1'b1;
            cq_size_q[q*QPTR_W+:QPTR_W] <= attr_size;
            cq_base_q[q*BASE_W+:BASE_W] <= attr_base;
          end
          if (db_set && (cq_s2 == QID_W'(q))) begin
            cq_head_q[q*QPTR_W+:QPTR_W] <= value_s2;
          end
          if (park_s2 && (cq_s2 == QID_W'(q))) begin
            cq_held_back_q[q] <= 1'b1;
          end
          if (post && (cq_s2 == QID_W'(q))) begin
            cq_tail_q[q*QPTR_W+:QPTR_W] <= s2_next;
            if (s2_tail == s2_size) begin
              cq_phase_q[q] <= !cq_phase_q[q];
              if (cq_laps_q[q*2+:2] != 2'd3) begin
                cq_laps_q[q*2+:2] <= cq_laps_q[q*2+:2] + 2'd1;
              end
            end
          end
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // CQ entries: space, slot and phase
  // ----------------------------------------------------------------------------
  wire [63:0] s2_addr = {s2_base, 12'h000} + 64'({s2_tail, 4'h0});

  a_cq_known :
  assert property (@(posedge clk) !rst_n || !post || cq_known_q[cq_s2]);

  a_cq_not_full :
  assert property (@(posedge clk) !rst_n || !post || (s2_next != s2_head));

  a_cq_slot :
  assert property (@(posedge clk) !rst_n || !post || (push_addr == s2_addr));

  a_cq_phase :
  assert property (@(posedge clk) !rst_n || !post || (push_data[112] == cq_phase_q[cq_s2]));

  // ----------------------------------------------------------------------------
  // CQ rows and flags against the reference
  // ----------------------------------------------------------------------------
  // The row is read for a held post and an accepted doorbell. A fresh CQ has
  // no row yet and must still be empty in the reference.
  wire cq_row_read = (post_s2 && !impl_s2) || (db_s2 && !gone_s2);

  a_cq_row :
  assert property (@(posedge clk) !rst_n || !cq_row_read || fresh_s2 ||
      ((cqrow_tail_s2 == s2_tail) && (cqrow_phase_s2 == cq_phase_q[cq_s2]) && (cqrow_head_s2 == s2_head)));

  a_cq_fresh :
  assert property (@(posedge clk) !rst_n || !cq_row_read || !fresh_s2 ||
      ((s2_tail == '0) && cq_phase_q[cq_s2] && (s2_head == '0)));

  a_cq_attr :
  assert property (@(posedge clk) !rst_n || !cq_row_read || (attr_size_s2 == s2_size));

  logic [NUM_QUEUES-1:0] parked_full;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      parked_full[q] = !cq_parked[q] ||
          (((cq_tail_q[q*QPTR_W+:QPTR_W] == cq_size_q[q*QPTR_W+:QPTR_W]) ? '0 :
            cq_tail_q[q*QPTR_W+:QPTR_W] + 1'b1) == cq_head_q[q*QPTR_W+:QPTR_W]);
    end
  end

  a_cq_parked :
  assert property (@(posedge clk) !rst_n || &parked_full);

  // ----------------------------------------------------------------------------
  // CQ head doorbells
  // ----------------------------------------------------------------------------
  logic db_wait_q;
  logic db_expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_wait_q   <= 1'b0;
      db_expect_q <= 1'b0;
    end else begin
      db_wait_q   <= db_s2;
      db_expect_q <= db_expect;
    end
  end

  a_cq_db_done :
  assert property (@(posedge clk) !rst_n || (done_valid == db_wait_q));

  a_cq_db_verdict :
  assert property (@(posedge clk) !rst_n || !done_valid || (done_ok == db_expect_q));

  // ----------------------------------------------------------------------------
  // Row read-modify-write hazards
  // ----------------------------------------------------------------------------
  // Between its read and its write a row belongs to one operation, and the
  // busy bits name exactly the rows in flight.
  logic [NUM_QUEUES-1:0] cq_owner_ok;
  logic [NUM_QUEUES-1:0] sq_owner_ok;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      cq_owner_ok[q] = (cq_busy[q] == ((valid_s1 && db_s1 && (qid_s1 == QID_W'(q))) ||
                                       (valid_s2 && (held_s2 || db_s2) && (cq_s2 == QID_W'(q))))) &&
                       !(valid_s1 && db_s1 && (qid_s1 == QID_W'(q)) &&
                         valid_s2 && (held_s2 || db_s2) && (cq_s2 == QID_W'(q)));
      sq_owner_ok[q] = (sq_busy[q] == ((valid_s1 && !db_s1 && (sq_s1 == QID_W'(q))) ||
                                       (valid_s2 && !db_s2 && (sq_s2 == QID_W'(q))))) &&
                       !(valid_s1 && !db_s1 && (sq_s1 == QID_W'(q)) &&
                         valid_s2 && !db_s2 && (sq_s2 == QID_W'(q)));
    end
  end

  a_cq_owner :
  assert property (@(posedge clk) !rst_n || &cq_owner_ok);

  a_sq_owner :
  assert property (@(posedge clk) !rst_n || &sq_owner_ok);

  // ----------------------------------------------------------------------------
  // Reference SQ rows
  // ----------------------------------------------------------------------------
  // The head copy is one past the stamp of the newest record taken, and
  // restarts at 0 when the SQ row lands for a Create SQ.
  logic [NUM_QUEUES*QPTR_W-1:0] sq_size_q;
  logic [NUM_QUEUES*QID_W-1:0]  sq_cqid_q;
  logic [NUM_QUEUES*QPTR_W-1:0] sq_head_q;
  logic [NUM_QUEUES-1:0]        sq_known_q;
  logic [NUM_QUEUES-1:0]        sq_head_wrap_q;

  wire [QPTR_W-1:0] take_size = sq_size_q[rec_sqid*QPTR_W+:QPTR_W];
  wire              take      = rec_valid && rec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_size_q      <= '0;
      sq_cqid_q      <= '0;
      sq_head_q      <= '0;
      sq_known_q     <= '0;
      sq_head_wrap_q <= '0;
    end else begin
      for (int s = 0; s < NUM_QUEUES; s++) begin
        if (sq_land && (sq_land_qid == QID_W'(s))) begin
          sq_size_q[s*QPTR_W+:QPTR_W] <= sq_land_size;
          sq_cqid_q[s*QID_W+:QID_W]   <= sq_land_cqid;
          sq_head_q[s*QPTR_W+:QPTR_W] <= '0;
          sq_known_q[s]               <= 1'b1;
          sq_head_wrap_q[s]           <= 1'b0;
        end else if (take && (rec_sqid == QID_W'(s))) begin
          sq_head_q[s*QPTR_W+:QPTR_W] <= (rec_stamp == take_size) ? '0 : rec_stamp + 1'b1;
          if (rec_stamp == take_size) begin
            sq_head_wrap_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  // Stamps come from the command unit within the SQ it was set up with
  m_rec_stamp :
  assume property (@(posedge clk) !rst_n || !take || (sq_known_q[rec_sqid] && (rec_stamp <= take_size)));

  a_sq_row :
  assert property (@(posedge clk) !rst_n || !post_s1 ||
      ((row_head_s1 == sq_head_q[sq_s1*QPTR_W+:QPTR_W]) && (row_cqid_s1 == sq_cqid_q[sq_s1*QID_W+:QID_W]) &&
       (row_size_s1 == sq_size_q[sq_s1*QPTR_W+:QPTR_W])));

  a_sq_head :
  assert property (@(posedge clk) !rst_n || !post ||
      (push_data[64+:16] == 16'(sq_head_q[sq_s2*QPTR_W+:QPTR_W])));

  a_sq_cq :
  assert property (@(posedge clk) !rst_n || !post || (cq_s2 == sq_cqid_q[sq_s2*QID_W+:QID_W]));

  // ----------------------------------------------------------------------------
  // Reference records and per-SQ lists
  // ----------------------------------------------------------------------------
  // Records of one SQ are posted in the order they were taken. A record may
  // leave without an entry only if its SQ was deleting, or the controller
  // stopping, at some point while the unit held it.
  logic [NUM_CTX-1:0]          held_q;
  logic [NUM_CTX-1:0]          posted_q;
  logic [NUM_CTX-1:0]          excused_q;
  logic [NUM_CTX*QID_W-1:0]    sqid_q;
  logic [NUM_CTX*16-1:0]       cid_q;
  logic [NUM_CTX*15-1:0]       status_q;
  logic [NUM_CTX*64-1:0]       dw_q;
  logic [NUM_CTX*CTX_W-1:0]    next_q;
  logic [NUM_QUEUES*CTX_W-1:0] lhead_q;
  logic [NUM_QUEUES*CTX_W-1:0] ltail_q;
  logic [NUM_QUEUES*CNT_W-1:0] count_q;

  wire pop_entry = cqe_valid && cqe_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= '0;
      posted_q  <= '0;
      excused_q <= '0;
      lhead_q   <= '0;
      ltail_q   <= '0;
      count_q   <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (take && (rec_ctx == CTX_W'(c))) begin
          held_q[c]    <= 1'b1;
          posted_q[c]  <= 1'b0;
          excused_q[c] <= sq_deleting[rec_sqid] || ctrl_stop;
        end else begin
          if (free_valid && (free_ctx == CTX_W'(c))) begin
            held_q[c] <= 1'b0;
          end
          if (pop_entry && (cqe_ctx == CTX_W'(c))) begin
            posted_q[c] <= 1'b1;
          end
          if (held_q[c] && (sq_deleting[sqid_q[c*QID_W+:QID_W]] || ctrl_stop)) begin
            excused_q[c] <= 1'b1;
          end
        end
      end

      for (int s = 0; s < NUM_QUEUES; s++) begin
        if (take && (rec_sqid == QID_W'(s))) begin
          ltail_q[s*CTX_W+:CTX_W] <= rec_ctx;
          if (count_q[s*CNT_W+:CNT_W] == '0) begin
            lhead_q[s*CTX_W+:CTX_W] <= rec_ctx;
          end
          count_q[s*CNT_W+:CNT_W] <= count_q[s*CNT_W+:CNT_W] + 1'b1;
        end else if (push && (sq_s2 == QID_W'(s))) begin
          lhead_q[s*CTX_W+:CTX_W] <= next_q[lhead_q[s*CTX_W+:CTX_W]*CTX_W+:CTX_W];
          count_q[s*CNT_W+:CNT_W] <= count_q[s*CNT_W+:CNT_W] - 1'b1;
        end
      end
    end
  end

  // Record contents and list links are read only while the record is held
  always_ff @(posedge clk) begin
    if (take) begin
      sqid_q[rec_ctx*QID_W+:QID_W] <= rec_sqid;
      cid_q[rec_ctx*16+:16]        <= rec_cid;
      status_q[rec_ctx*15+:15]     <= rec_status;
      dw_q[rec_ctx*64+:64]         <= rec_dw;
      if (count_q[rec_sqid*CNT_W+:CNT_W] != '0) begin
        next_q[ltail_q[rec_sqid*CTX_W+:CTX_W]*CTX_W+:CTX_W] <= rec_ctx;
      end
    end
  end

  // A context is handed over again only after its free
  m_rec_free :
  assume property (@(posedge clk) !rst_n || !rec_valid || !held_q[rec_ctx]);

  a_rec_free_once :
  assert property (@(posedge clk) !rst_n || !free_valid || held_q[free_ctx]);

  a_rec_free_sqid :
  assert property (@(posedge clk) !rst_n || !free_valid || (free_sqid == sqid_q[free_ctx*QID_W+:QID_W]));

  a_rec_free_entry :
  assert property (@(posedge clk) !rst_n || !free_valid || posted_q[free_ctx] || excused_q[free_ctx]);

  a_rec_entry_once :
  assert property (@(posedge clk) !rst_n || !cqe_valid || (held_q[cqe_ctx] && !posted_q[cqe_ctx]));

  a_rec_entry_ids :
  assert property (@(posedge clk) !rst_n || !cqe_valid ||
      ((cqe_data[80+:16] == 16'(sqid_q[cqe_ctx*QID_W+:QID_W])) && (cqe_data[96+:16] == cid_q[cqe_ctx*16+:16])));

  a_rec_entry_status :
  assert property (@(posedge clk) !rst_n || !cqe_valid ||
      ((cqe_data[113+:15] == status_q[cqe_ctx*15+:15]) && (cqe_data[63:0] == dw_q[cqe_ctx*64+:64])));

  // ----------------------------------------------------------------------------
  // List rows and link RAM against the reference lists
  // ----------------------------------------------------------------------------
  wire [CNT_W-1:0] s1_count = count_q[sq_s1*CNT_W+:CNT_W];
  wire [CNT_W-1:0] s2_count = count_q[sq_s2*CNT_W+:CNT_W];
  wire [CTX_W-1:0] s2_lhead = lhead_q[sq_s2*CTX_W+:CTX_W];

  a_rec_list_row :
  assert property (@(posedge clk) !rst_n || !post_s1 ||
      ((s1_count != '0) && (row_lhead_s1 == lhead_q[sq_s1*CTX_W+:CTX_W]) &&
       (row_ltail_s1 == ltail_q[sq_s1*CTX_W+:CTX_W])));

  a_rec_order :
  assert property (@(posedge clk) !rst_n || !push || (ctx_s2 == s2_lhead));

  a_rec_link :
  assert property (@(posedge clk) !rst_n || !post_s2 ||
      ((last_s2 == (s2_count == CNT_W'(1))) && (last_s2 || (link_s2 == next_q[s2_lhead*CTX_W+:CTX_W]))));

  logic [NUM_QUEUES-1:0] list_agree;

  always_comb begin
    for (int s = 0; s < NUM_QUEUES; s++) begin
      list_agree[s] = sq_busy[s] || (list_valid[s] == (count_q[s*CNT_W+:CNT_W] != '0));
    end
  end

  a_rec_list_valid :
  assert property (@(posedge clk) !rst_n || &list_agree);

  // ----------------------------------------------------------------------------
  // Reachability
  // ----------------------------------------------------------------------------
  c_cq_second_wrap :
  cover property (@(posedge clk) rst_n && post && (cq_laps_q[cq_s2*2+:2] == 2'd1) && (s2_tail == s2_size));

  c_cq_full :
  cover property (@(posedge clk) rst_n && park_s2);

  c_cq_released :
  cover property (@(posedge clk) rst_n && post && cq_held_back_q[cq_s2]);

  c_cq_refused :
  cover property (@(posedge clk) rst_n && done_valid && !done_ok);

  c_sq_head_wrap :
  cover property (@(posedge clk) rst_n && post && sq_head_wrap_q[sq_s2]);

  c_rec_dropped :
  cover property (@(posedge clk) rst_n && free_valid && !posted_q[free_ctx]);

  c_rec_entry :
  cover property (@(posedge clk) rst_n && pop_entry);

  c_rec_freed :
  cover property (@(posedge clk) rst_n && free_valid && posted_q[free_ctx]);

  c_rec_list_next :
  cover property (@(posedge clk) rst_n && post && !last_s2);

endmodule
