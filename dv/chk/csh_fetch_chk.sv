// ============================================================================
// csh_fetch_chk.sv
// Submission fetch assertions
// ============================================================================

module csh_fetch_chk #(
    parameter int NUM_QUEUES = 33,
    parameter int NUM_CTX    = 256,
    parameter int IO_LIMIT   = 248,
    parameter int QID_W      = 6,
    parameter int QPTR_W     = 12,
    parameter int CNT_W      = 9,
    parameter int N_W        = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        fetch_hrd_valid,
    input logic                        fetch_hrd_ready,
    input logic [63:0]                 fetch_hrd_addr,
    input logic [4:0]                  fetch_hrd_beats,
    input logic [7:0]                  fetch_hrd_cookie,
    input logic                        fetch_cmd_valid,
    input logic                        fetch_cmd_ready,
    input logic [QID_W-1:0]            fetch_cmd_sqid,
    input logic [15:0]                 fetch_cmd_seq,
    input logic                        fetch_qrd_valid,
    input logic                        fetch_qrd_ready,
    input logic [QID_W-1:0]            fetch_qrd_qid,
    input logic                        c2_issue,
    input logic [N_W-1:0]              c2_n,
    input logic                        hrdq_in_ready,
    input logic [CNT_W-1:0]            credits,
    input logic [CNT_W-1:0]            io_count,
    input logic [NUM_QUEUES-1:0]       busy,
    input logic                        pick,
    input logic [QID_W-1:0]            pick_qid,
    input logic [NUM_QUEUES*CNT_W-1:0] inflight
);

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  csh_vr_chk #(.WIDTH(64 + 5 + 8)) u_hrd_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fetch_hrd_valid),
      .ready(fetch_hrd_ready),
      .data ({fetch_hrd_addr, fetch_hrd_beats, fetch_hrd_cookie})
  );

  csh_vr_chk #(.WIDTH(QID_W + 16)) u_cmd_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fetch_cmd_valid),
      .ready(fetch_cmd_ready),
      .data ({fetch_cmd_sqid, fetch_cmd_seq})
  );

  csh_vr_chk #(.WIDTH(QID_W)) u_qrd_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fetch_qrd_valid),
      .ready(fetch_qrd_ready),
      .data (fetch_qrd_qid)
  );

  // ----------------------------------------------------------------------------
  // Read shape
  // ----------------------------------------------------------------------------
  a_hrd_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_hrd_valid |-> (fetch_hrd_beats >= 5'd2) && (fetch_hrd_beats <= 5'd16) && !fetch_hrd_beats[0])
  else $error("csh_fetch_chk: SQ read of %0d beats", fetch_hrd_beats);

  a_hrd_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_hrd_valid |-> ({1'b0, fetch_hrd_addr[11:0]} + {3'd0, fetch_hrd_beats, 5'd0}) <= 13'h1000)
  else $error("csh_fetch_chk: SQ read crosses 4 KiB");

  a_hrd_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_hrd_valid |-> (fetch_hrd_addr[5:0] == 6'd0))
  else $error("csh_fetch_chk: SQ read not entry aligned");

  // ----------------------------------------------------------------------------
  // Reservation invariants
  // ----------------------------------------------------------------------------
  a_issue_room :
  assert property (@(posedge clk) disable iff (!rst_n) c2_issue |-> hrdq_in_ready)
  else $error("csh_fetch_chk: issue with the read FIFO full");

  a_issue_n :
  assert property (@(posedge clk) disable iff (!rst_n) c2_issue |-> (c2_n >= 1) && (c2_n <= 8))
  else $error("csh_fetch_chk: issue of %0d entries", c2_n);

  a_credits_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(credits) <= NUM_CTX)
  else $error("csh_fetch_chk: %0d credits above the context count", credits);

  a_io_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(io_count) <= IO_LIMIT)
  else $error("csh_fetch_chk: %0d I/O commands in flight above the limit", io_count);

  a_pick_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> !busy[pick_qid])
  else $error("csh_fetch_chk: SQ %0d picked while busy", pick_qid);

  genvar queue_index;
  generate
    for (queue_index = 0; queue_index < NUM_QUEUES; queue_index++) begin : g_queue
      a_inflight_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          32'(inflight[queue_index*CNT_W +: CNT_W]) <= NUM_CTX)
      else $error("csh_fetch_chk: SQ %0d in-flight count out of range", queue_index);
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Coverage
  // ----------------------------------------------------------------------------
  c_full_burst : cover property (@(posedge clk) c2_issue && (c2_n == 8));
  c_io_limit   : cover property (@(posedge clk) 32'(io_count) == IO_LIMIT);

endmodule
