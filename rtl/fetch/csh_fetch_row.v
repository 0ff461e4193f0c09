// ============================================================================
// csh_fetch_row.v
// Fetch row pipeline and in-flight counts
// ============================================================================

module csh_fetch_row #(
  parameter NUM_QUEUES = 33
) (
  clk,
  rst_n,
  fetch_pick,
  fetch_arb_qid,
  fetch_lookup_go,
  fetch_lookup_qid,
  regs_sqt_rd_data,
  qctx_rd_row,
  fetch_row_pick,
  fetch_row_create,
  fetch_row_qid,
  fetch_row_burst,
  regs_fetch_enable,
  qctx_sq_valid,
  qctx_sq_deleting,
  fetch_pend_cnt,
  fetch_credits_q,
  fetch_io_left,
  fetch_c2_slot,
  fetch_hrd_ready,
  fetch_r0_valid,
  fetch_r0_qid,
  fetch_row_ready,
  fetch_lookup_cls,
  fetch_c1_pick_q,
  fetch_c1_create_q,
  fetch_c1_qid_q,
  fetch_c1_ptr_q,
  fetch_c1_burst_q,
  fetch_c2_issue,
  fetch_c2_n,
  fetch_c2_empty,
  fetch_hrd_valid,
  fetch_hrd_addr,
  fetch_hrd_beats,
  fetch_hrd_cookie,
  fetch_hrdq_count,
  fetch_r1_qid_q,
  fetch_r1_zero
);

  `include "csh_params.vh"
  `include "csh_msg.vh"
  `include "csh_fetch_defs.vh"
  `include "csh_ram_shapes.vh"
  `include "csh_clog2.vh"

  localparam ROW_AW = csh_clog2(NUM_QUEUES);
  localparam LAST_ROW = NUM_QUEUES - 1;
  localparam HRDQ_COUNT_W = csh_clog2(CSH_FETCH_HRDQ_DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire fetch_pick;
  input wire [CSH_QID_W-1:0] fetch_arb_qid;
  input wire fetch_lookup_go;
  input wire [CSH_QID_W-1:0] fetch_lookup_qid;
  input wire [CSH_QPTR_W-1:0] regs_sqt_rd_data;
  input wire [CSH_QROW_W-1:0] qctx_rd_row;
  input wire fetch_row_pick;
  input wire fetch_row_create;
  input wire [CSH_QID_W-1:0] fetch_row_qid;
  input wire [CSH_FETCH_N_W-1:0] fetch_row_burst;
  input wire regs_fetch_enable;
  input wire [NUM_QUEUES-1:0] qctx_sq_valid;
  input wire [NUM_QUEUES-1:0] qctx_sq_deleting;
  input wire [CSH_FETCH_CNT_W-1:0] fetch_pend_cnt;
  input wire [CSH_FETCH_CNT_W-1:0] fetch_credits_q;
  input wire [CSH_FETCH_CNT_W-1:0] fetch_io_left;
  input wire [CSH_SQE_SLOT_W-1:0] fetch_c2_slot;
  input wire fetch_hrd_ready;
  input wire fetch_r0_valid;
  input wire [CSH_QID_W-1:0] fetch_r0_qid;

  output reg [NUM_QUEUES-1:0] fetch_row_ready;
  output wire [CSH_PRIO_W-1:0] fetch_lookup_cls;
  output reg fetch_c1_pick_q;
  output reg fetch_c1_create_q;
  output reg [CSH_QID_W-1:0] fetch_c1_qid_q;
  output reg [CSH_QPTR_W-1:0] fetch_c1_ptr_q;
  output reg [CSH_FETCH_N_W-1:0] fetch_c1_burst_q;
  output wire fetch_c2_issue;
  output wire [CSH_FETCH_N_W-1:0] fetch_c2_n;
  output wire fetch_c2_empty;
  output wire fetch_hrd_valid;
  output wire [CSH_HADDR_W-1:0] fetch_hrd_addr;
  output wire [CSH_RD_BEATS_W-1:0] fetch_hrd_beats;
  output wire [CSH_COOKIE_W-1:0] fetch_hrd_cookie;
  output wire [HRDQ_COUNT_W-1:0] fetch_hrdq_count;
  output reg [CSH_QID_W-1:0] fetch_r1_qid_q;
  output wire fetch_r1_zero;

  // ----------------------------------------------------------------------------
  // Row clear after reset
  // ----------------------------------------------------------------------------
  // The row RAMs have no reset, so each row is written with a zero pointer and
  // zero counts before a pick, lookup or Create SQ may use it. The clear takes
  // the write ports only in cycles that no operation needs them.
  reg                     fetch_init_q;
  reg     [CSH_QID_W-1:0] fetch_init_row_q;
  wire                    fetch_init_go;
  reg                     fetch_r1_valid_q;
  integer                 ready_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_init_q     <= 1'b1;
      fetch_init_row_q <= {CSH_QID_W{1'b0}};
    end else if (fetch_init_go) begin
      fetch_init_row_q <= fetch_init_row_q + 1'b1;
      if (fetch_init_row_q == LAST_ROW[CSH_QID_W-1:0]) begin
        fetch_init_q <= 1'b0;
      end
    end
  end

  always @(*) begin
    for (ready_index = 0; ready_index < NUM_QUEUES; ready_index = ready_index + 1) begin
      fetch_row_ready[ready_index] = !fetch_init_q || (ready_index[CSH_QID_W-1:0] < fetch_init_row_q);
    end
  end

  // ----------------------------------------------------------------------------
  // Pick row RAM and SQ tail read
  // ----------------------------------------------------------------------------
  // A pick reads its row and its SQ tail in the pick cycle. The data waits in
  // a FIFO beside the request FIFO until the queue row comes back, which is at
  // least two cycles after the pick.
  wire                       fetch_row_wen;
  wire [         ROW_AW-1:0] fetch_row_waddr;
  wire [CSH_FETCH_ROW_W-1:0] fetch_row_wdata;
  wire [CSH_FETCH_ROW_W-1:0] fetch_row_wmask;
  wire [CSH_FETCH_ROW_W-1:0] fetch_row_rdata;
  wire [      CSH_QID_W-1:0] fetch_row_raddr = fetch_pick ? fetch_arb_qid : fetch_lookup_qid;

  csh_ram_1r1w #(
    .DEPTH(NUM_QUEUES),
    .WIDTH(CSH_FETCH_ROW_W),
    .SHAPE(CSH_SHAPE_RF_64X64)
  ) u_row_ram (
    .clk      (clk),
    .ram_ren  (fetch_pick || fetch_lookup_go),
    .ram_raddr(fetch_row_raddr[ROW_AW-1:0]),
    .ram_rdata(fetch_row_rdata),
    .ram_wen  (fetch_row_wen),
    .ram_waddr(fetch_row_waddr),
    .ram_wdata(fetch_row_wdata),
    .ram_wmask(fetch_row_wmask)
  );

  assign fetch_lookup_cls = fetch_row_rdata[CSH_FETCH_ROW_CLS_LSB+:CSH_PRIO_W];

  reg fetch_pick_rd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pick_rd_q <= 1'b0;
    end else begin
      fetch_pick_rd_q <= fetch_pick;
    end
  end

  localparam PICKD_W = 2 * CSH_QPTR_W + CSH_FETCH_CNT_W;

  wire               fetch_pickd_in_ready;
  wire               fetch_pickd_out_valid;
  wire [PICKD_W-1:0] fetch_pickd_out_data;
  wire [        2:0] fetch_pickd_count;

  csh_fifo #(
    .WIDTH(PICKD_W),
    .DEPTH(CSH_FETCH_PICKQ_DEPTH)
  ) u_pickd (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(fetch_pick_rd_q),
    .in_ready(fetch_pickd_in_ready),
    .in_data({
      regs_sqt_rd_data,
      fetch_row_rdata[CSH_FETCH_ROW_PTR_LSB+:CSH_QPTR_W],
      fetch_row_rdata[CSH_FETCH_ROW_ISSUED_LSB+:CSH_FETCH_CNT_W]
    }),
    .out_valid(fetch_pickd_out_valid),
    .out_ready(fetch_row_pick),
    .out_data(fetch_pickd_out_data),
    .fifo_count(fetch_pickd_count)
  );

  // ----------------------------------------------------------------------------
  // Stage C1: row fields and pointer differences
  // ----------------------------------------------------------------------------
  reg [CSH_QPTR_W-1:0] fetch_c1_size_q;
  reg [CSH_QPTR_W:0] fetch_c1_diff_q;
  reg [CSH_QPTR_W:0] fetch_c1_diff_wrap_q;
  reg [CSH_QPTR_W:0] fetch_c1_to_wrap_q;
  reg [CSH_FETCH_N_W-1:0] fetch_c1_to_page_q;
  reg [CSH_QROW_SQ_BASE_W-1:0] fetch_c1_base_q;
  reg [CSH_FETCH_CNT_W-1:0] fetch_c1_issued_q;
  reg [CSH_PRIO_W-1:0] fetch_c1_cls_q;

  wire [CSH_QPTR_W-1:0] fetch_row_size = qctx_rd_row[CSH_QROW_SQ_SIZE_LSB+:CSH_QPTR_W];
  wire [CSH_QPTR_W-1:0] fetch_row_tail = fetch_pickd_out_data[CSH_QPTR_W+CSH_FETCH_CNT_W+:CSH_QPTR_W];
  wire [CSH_QPTR_W-1:0] fetch_row_ptr = fetch_pickd_out_data[CSH_FETCH_CNT_W+:CSH_QPTR_W];
  wire [CSH_FETCH_CNT_W-1:0] fetch_row_issued = fetch_pickd_out_data[CSH_FETCH_CNT_W-1:0];
  wire [CSH_QPTR_W:0] fetch_row_diff = {1'b0, fetch_row_tail} - {1'b0, fetch_row_ptr};
  wire [CSH_QPTR_W:0] fetch_row_to_wrap = {1'b0, fetch_row_size} + 1'b1 - {1'b0, fetch_row_ptr};
  wire [CSH_FETCH_ENTRY_SHIFT:0] fetch_row_to_page = CSH_FETCH_PAGE_ENTRIES[CSH_FETCH_ENTRY_SHIFT:0] -
                                                     {1'b0, fetch_row_ptr[CSH_FETCH_ENTRY_SHIFT-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_c1_pick_q   <= 1'b0;
      fetch_c1_create_q <= 1'b0;
      fetch_c1_qid_q    <= {CSH_QID_W{1'b0}};
    end else begin
      fetch_c1_pick_q   <= fetch_row_pick;
      fetch_c1_create_q <= fetch_row_create;
      fetch_c1_qid_q    <= fetch_row_qid;
    end
  end

  always @(posedge clk) begin
    if (fetch_row_pick) begin
      fetch_c1_ptr_q <= fetch_row_ptr;
      fetch_c1_size_q <= fetch_row_size;
      fetch_c1_diff_q <= fetch_row_diff;
      fetch_c1_diff_wrap_q <= fetch_row_diff + {1'b0, fetch_row_size} + 1'b1;
      fetch_c1_to_wrap_q <= fetch_row_to_wrap;
      fetch_c1_burst_q <= fetch_row_burst;
      fetch_c1_to_page_q   <= (fetch_row_to_page > {3'd0, CSH_FETCH_N_MAX}) ? CSH_FETCH_N_MAX :
                              fetch_row_to_page[CSH_FETCH_N_W-1:0];
      fetch_c1_base_q <= qctx_rd_row[CSH_QROW_SQ_BASE_LSB+:CSH_QROW_SQ_BASE_W];
      fetch_c1_issued_q <= fetch_row_issued;
    end
    if (fetch_row_create) begin
      fetch_c1_cls_q <= qctx_rd_row[CSH_QROW_SQ_PRIO_LSB+:CSH_PRIO_W];
    end
  end

  // ----------------------------------------------------------------------------
  // Stage C2: entry count, reservation and row write
  // ----------------------------------------------------------------------------
  function [CSH_FETCH_N_W-1:0] sat_n;
    input [CSH_QPTR_W:0] value;
    begin
      sat_n = (value > {{(CSH_QPTR_W+1-CSH_FETCH_N_W){1'b0}}, CSH_FETCH_N_MAX}) ? CSH_FETCH_N_MAX :
              value[CSH_FETCH_N_W-1:0];
    end
  endfunction

  function [CSH_FETCH_N_W-1:0] min_n;
    input [CSH_FETCH_N_W-1:0] first;
    input [CSH_FETCH_N_W-1:0] second;
    begin
      min_n = (first < second) ? first : second;
    end
  endfunction

  wire [CSH_QPTR_W:0] fetch_c2_avail = fetch_c1_diff_q[CSH_QPTR_W] ? fetch_c1_diff_wrap_q : fetch_c1_diff_q;
  // Contexts left once the other picks in flight keep one each. Both results
  // are formed from flops, and the pick of this cycle only selects. The ring
  // needs no limit here, because this pick holds slots for its whole burst.
  function [CSH_FETCH_CNT_W-1:0] left_after;
    input [CSH_FETCH_CNT_W-1:0] total;
    input [CSH_FETCH_CNT_W-1:0] held;
    begin
      left_after = (total > held) ? (total - held) : {CSH_FETCH_CNT_W{1'b0}};
    end
  endfunction

  function [CSH_FETCH_N_W-1:0] res_limit;
    input io;
    input [CSH_FETCH_CNT_W-1:0] held;
    input [CSH_FETCH_CNT_W-1:0] credits;
    input [CSH_FETCH_CNT_W-1:0] io_left;
    reg [CSH_FETCH_N_W-1:0] ctx_n;
    begin
      ctx_n = sat_n({{(CSH_QPTR_W + 1 - CSH_FETCH_CNT_W) {1'b0}}, left_after(credits, held)});
      if (io) begin
        ctx_n = min_n(ctx_n, sat_n({{(CSH_QPTR_W + 1 - CSH_FETCH_CNT_W) {1'b0}}, left_after(io_left, held)}));
      end
      res_limit = ctx_n;
    end
  endfunction

  wire fetch_c1_io = (fetch_c1_qid_q != {CSH_QID_W{1'b0}});
  wire [CSH_FETCH_CNT_W-1:0] fetch_held_others = fetch_pend_cnt - 1'b1;
  wire [CSH_FETCH_N_W-1:0] fetch_c2_res_alone = res_limit(
      fetch_c1_io, fetch_held_others, fetch_credits_q, fetch_io_left
  );
  wire [CSH_FETCH_N_W-1:0] fetch_c2_res_pick = res_limit(fetch_c1_io, fetch_pend_cnt, fetch_credits_q, fetch_io_left);
  wire [CSH_FETCH_N_W-1:0] fetch_c2_queue_n = min_n(
      min_n(sat_n(fetch_c2_avail), sat_n(fetch_c1_to_wrap_q)), min_n(fetch_c1_burst_q, fetch_c1_to_page_q)
  );
  wire [CSH_FETCH_N_W-1:0] fetch_c2_res_n = fetch_pick ? fetch_c2_res_pick : fetch_c2_res_alone;
  wire fetch_c2_allowed = regs_fetch_enable && qctx_sq_valid[fetch_c1_qid_q] && !qctx_sq_deleting[fetch_c1_qid_q];

  wire fetch_hrdq_in_ready;
  assign fetch_c2_n     = fetch_c2_allowed ? min_n(fetch_c2_queue_n, fetch_c2_res_n) : {CSH_FETCH_N_W{1'b0}};
  assign fetch_c2_issue = fetch_c1_pick_q && (fetch_c2_n != {CSH_FETCH_N_W{1'b0}});
  assign fetch_c2_empty = fetch_c1_pick_q && (fetch_c2_avail == {(CSH_QPTR_W + 1) {1'b0}});
  wire [CSH_QPTR_W:0] fetch_c2_next = {1'b0, fetch_c1_ptr_q} + {{(CSH_QPTR_W + 1 - CSH_FETCH_N_W) {1'b0}}, fetch_c2_n};
  wire fetch_c2_wrap = (fetch_c2_next == {1'b0, fetch_c1_size_q} + 1'b1);
  wire [CSH_QPTR_W-1:0] fetch_c2_ptr_new = fetch_c2_wrap ? {CSH_QPTR_W{1'b0}} : fetch_c2_next[CSH_QPTR_W-1:0];
  wire [CSH_FETCH_CNT_W-1:0] fetch_c2_issued_new = fetch_c1_issued_q +
                                                   {{(CSH_FETCH_CNT_W-CSH_FETCH_N_W){1'b0}}, fetch_c2_n};

  // Create SQ sets the pointer and class and keeps the issued count
  localparam [CSH_FETCH_ROW_W-1:0] ROW_CREATE_MASK = {
    {(CSH_FETCH_ROW_W - CSH_FETCH_ROW_ISSUED_LSB) {1'b0}}, {CSH_FETCH_ROW_ISSUED_LSB{1'b1}}
  };

  assign fetch_init_go = fetch_init_q && !fetch_c2_issue && !fetch_c1_create_q && !fetch_r1_valid_q;
  assign fetch_row_wen = fetch_init_go || fetch_c2_issue || fetch_c1_create_q;
  assign fetch_row_waddr = fetch_init_go ? fetch_init_row_q[ROW_AW-1:0] : fetch_c1_qid_q[ROW_AW-1:0];
  assign fetch_row_wdata = fetch_init_go ? {CSH_FETCH_ROW_W{1'b0}} :
                           fetch_c1_create_q ? {{CSH_FETCH_CNT_W{1'b0}}, fetch_c1_cls_q, {CSH_QPTR_W{1'b0}}} :
                           {fetch_c2_issued_new, {CSH_PRIO_W{1'b0}}, fetch_c2_ptr_new};
  assign fetch_row_wmask = fetch_init_go ? {CSH_FETCH_ROW_W{1'b1}} :
                           fetch_c1_create_q ? ROW_CREATE_MASK :
                           ~({{(CSH_FETCH_ROW_W-CSH_FETCH_ROW_ISSUED_LSB){1'b0}}, {CSH_PRIO_W{1'b1}},
                              {CSH_QPTR_W{1'b0}}});

  // C2 never stalls, because a pick is taken only while the issue FIFO has room
  // for every pick already in flight
  wire [CSH_HADDR_W-1:0] fetch_c2_addr = {fetch_c1_base_q, {CSH_PAGE_OFS_W{1'b0}}} +
                                         {{(CSH_HADDR_W-CSH_QPTR_W-CSH_FETCH_ENTRY_SHIFT){1'b0}},
                                          fetch_c1_ptr_q, {CSH_FETCH_ENTRY_SHIFT{1'b0}}};

  wire fetch_hrdq_out_valid;
  wire [CSH_HADDR_W+CSH_RD_BEATS_W+CSH_COOKIE_W-1:0] fetch_hrdq_out_data;

  csh_fifo #(
    .WIDTH(CSH_HADDR_W + CSH_RD_BEATS_W + CSH_COOKIE_W),
    .DEPTH(CSH_FETCH_HRDQ_DEPTH)
  ) u_hrdq (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (fetch_c2_issue),
    .in_ready  (fetch_hrdq_in_ready),
    .in_data   ({fetch_c2_addr, {fetch_c2_n, 1'b0}, {{(CSH_COOKIE_W - CSH_SQE_SLOT_W) {1'b0}}, fetch_c2_slot}}),
    .out_valid (fetch_hrdq_out_valid),
    .out_ready (fetch_hrd_ready),
    .out_data  (fetch_hrdq_out_data),
    .fifo_count(fetch_hrdq_count)
  );

  assign fetch_hrd_valid                                     = fetch_hrdq_out_valid;
  assign {fetch_hrd_addr, fetch_hrd_beats, fetch_hrd_cookie} = fetch_hrdq_out_data;

  // ----------------------------------------------------------------------------
  // Count pipeline
  // ----------------------------------------------------------------------------
  // The in-flight count of an SQ is its issued count, kept in the pick row,
  // less its retired count, kept in a row of its own. Retirements (frees and
  // drops) read the retired count and a copy of the issued count in stage R0
  // and write the retired count in stage R1, one per cycle.
  wire [CSH_FETCH_CNT_W-1:0] fetch_retired_rdata;
  wire [CSH_FETCH_CNT_W-1:0] fetch_issued_rdata;
  wire [CSH_FETCH_CNT_W-1:0] fetch_r1_retired_new;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_r1_valid_q <= 1'b0;
      fetch_r1_qid_q   <= {CSH_QID_W{1'b0}};
    end else begin
      fetch_r1_valid_q <= fetch_r0_valid;
      fetch_r1_qid_q   <= fetch_r0_qid;
    end
  end

  csh_ram_1r1w #(
    .DEPTH(NUM_QUEUES),
    .WIDTH(CSH_FETCH_CNT_W),
    .SHAPE(CSH_SHAPE_RF_64X64)
  ) u_retired_ram (
    .clk      (clk),
    .ram_ren  (fetch_r0_valid),
    .ram_raddr(fetch_r0_qid[ROW_AW-1:0]),
    .ram_rdata(fetch_retired_rdata),
    .ram_wen  (fetch_init_go || fetch_r1_valid_q),
    .ram_waddr(fetch_init_go ? fetch_init_row_q[ROW_AW-1:0] : fetch_r1_qid_q[ROW_AW-1:0]),
    .ram_wdata(fetch_init_go ? {CSH_FETCH_CNT_W{1'b0}} : fetch_r1_retired_new),
    .ram_wmask({CSH_FETCH_CNT_W{1'b1}})
  );

  // Copy of the issued count for the retire read port, written with the pick row
  csh_ram_1r1w #(
    .DEPTH(NUM_QUEUES),
    .WIDTH(CSH_FETCH_CNT_W),
    .SHAPE(CSH_SHAPE_RF_64X64)
  ) u_issued_ram (
    .clk      (clk),
    .ram_ren  (fetch_r0_valid),
    .ram_raddr(fetch_r0_qid[ROW_AW-1:0]),
    .ram_rdata(fetch_issued_rdata),
    .ram_wen  (fetch_init_go || fetch_c2_issue),
    .ram_waddr(fetch_row_waddr),
    .ram_wdata(fetch_init_go ? {CSH_FETCH_CNT_W{1'b0}} : fetch_c2_issued_new),
    .ram_wmask({CSH_FETCH_CNT_W{1'b1}})
  );

  // A read in the cycle of a write to its row returns the old value, so the
  // writes of that cycle are kept for R1
  reg                       fetch_rw_valid_q;
  reg [      CSH_QID_W-1:0] fetch_rw_qid_q;
  reg [CSH_FETCH_CNT_W-1:0] fetch_rw_retired_q;
  reg                       fetch_iw_valid_q;
  reg [      CSH_QID_W-1:0] fetch_iw_qid_q;
  reg [CSH_FETCH_CNT_W-1:0] fetch_iw_issued_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_rw_valid_q <= 1'b0;
      fetch_iw_valid_q <= 1'b0;
    end else begin
      fetch_rw_valid_q <= fetch_r1_valid_q;
      fetch_iw_valid_q <= fetch_c2_issue;
    end
  end

  always @(posedge clk) begin
    if (fetch_r1_valid_q) begin
      fetch_rw_qid_q     <= fetch_r1_qid_q;
      fetch_rw_retired_q <= fetch_r1_retired_new;
    end
    if (fetch_c2_issue) begin
      fetch_iw_qid_q    <= fetch_c1_qid_q;
      fetch_iw_issued_q <= fetch_c2_issued_new;
    end
  end

  wire [CSH_FETCH_CNT_W-1:0] fetch_r1_retired = (fetch_rw_valid_q && (fetch_rw_qid_q == fetch_r1_qid_q)) ?
                                                fetch_rw_retired_q : fetch_retired_rdata;
  wire [CSH_FETCH_CNT_W-1:0] fetch_r1_issued  = (fetch_iw_valid_q && (fetch_iw_qid_q == fetch_r1_qid_q)) ?
                                                fetch_iw_issued_q : fetch_issued_rdata;

  assign fetch_r1_retired_new = fetch_r1_retired + 1'b1;

  // The last retirement of an SQ clears its owed bit, unless an issue to the
  // same SQ sets it again in that cycle
  assign fetch_r1_zero        = fetch_r1_valid_q && (fetch_r1_retired_new == fetch_r1_issued);

endmodule
