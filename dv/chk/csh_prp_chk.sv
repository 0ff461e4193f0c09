// ============================================================================
// csh_prp_chk.sv
// Checker bound into csh_prp
// ============================================================================

module csh_prp_chk #(
    parameter int NUM_CTX  = 256,
    parameter int CTX_AW   = 8,
    parameter int PEND_NUM = 4,
    parameter int PEND_W   = 2,
    parameter int PST_W    = 3,
    parameter int STAGES   = 5
) (
    input logic                      clk,
    input logic                      rst_n,

    // Dispatch
    input logic                      cmd_disp_valid,
    input logic                      cmd_disp_ready,
    input logic [7:0]                cmd_disp_ctx,
    input logic [5:0]                cmd_disp_sqid,
    input logic [15:0]               cmd_disp_seq,
    input logic                      cmd_disp_fw,
    input logic [18:0]               cmd_disp_len,
    input logic [6:0]                cmd_disp_chunks,
    input logic [511:0]              cmd_disp_sqe,
    input logic                      prp_bedesc_valid,
    input logic                      prp_bedesc_ready,
    input logic [7:0]                prp_bedesc_ctx,
    input logic [7:0]                prp_bedesc_opcode,
    input logic [63:0]               prp_bedesc_slba,
    input logic [15:0]               prp_bedesc_nlb,
    input logic [15:0]               prp_bedesc_cid,
    input logic [15:0]               prp_bedesc_seq,
    input logic                      prp_mbox_valid,
    input logic                      prp_mbox_ready,
    input logic [7:0]                prp_mbox_ctx,
    input logic [15:0]               prp_mbox_seq,

    // Chunks
    input logic                      cmd_chunk_valid,
    input logic                      cmd_chunk_ready,
    input logic [7:0]                cmd_chunk_ctx,
    input logic [5:0]                cmd_chunk_chunk,
    input logic [12:0]               cmd_chunk_nbytes,
    input logic [18:0]               cmd_chunk_total_len,
    input logic                      cmd_chunk_skip,
    input logic                      prp_chunk_valid,
    input logic                      prp_chunk_ready,
    input logic [7:0]                prp_chunk_ctx,
    input logic [5:0]                prp_chunk_chunk,
    input logic [12:0]               prp_chunk_nbytes,
    input logic                      prp_chunk_skip,
    input logic [14:0]               prp_chunk_status,
    input logic [63:0]               prp_chunk_seg0_addr,
    input logic [12:0]               prp_chunk_seg0_len,
    input logic [63:0]               prp_chunk_seg1_addr,

    // List reads
    input logic                      prp_hrd_valid,
    input logic                      prp_hrd_ready,
    input logic [63:0]               prp_hrd_addr,
    input logic [4:0]                prp_hrd_beats,
    input logic [9:0]                prp_hrd_cookie,
    input logic [NUM_CTX-1:0]        cmd_ctx_err,
    input logic                      dma_prp_rsp_valid,
    input logic [9:0]                dma_rsp_cookie,
    input logic [3:0]                dma_rsp_beat,
    input logic                      dma_rsp_last,

    // Internal
    input logic                      prp_disp_write,
    input logic                      prp_ptr_ce,
    input logic                      prp_ptr_we,
    input logic [CTX_AW-1:0]         prp_ptr_addr,
    input logic [127:0]              prp_ptr_wdata,
    input logic                      prp_bank0_ce,
    input logic                      prp_bank0_we,
    input logic                      prp_bank1_ce,
    input logic                      prp_bank1_we,
    input logic                      prp_next_ce,
    input logic                      prp_next_we,
    input logic [CTX_AW-1:0]         prp_win_addr,
    input logic                      prp_look_take,
    input logic                      prp_look_open,
    input logic [PEND_W-1:0]         prp_look_index,
    input logic                      prp_rep_s1,
    input logic                      prp_rep_s4,
    input logic [STAGES-1:0]         prp_pipe_valid,
    input logic [STAGES*PEND_W-1:0]  prp_pipe_index,
    input logic                      prp_win_read_s3,
    input logic                      prp_land_busy,
    input logic                      prp_eng_out,
    input logic                      prp_eng_fill,
    input logic                      prp_eng_wait,
    input logic                      prp_eng_blocked,
    input logic                      prp_eng_skip,
    input logic [PEND_W-1:0]         prp_eng_index,
    input logic [PEND_NUM*PST_W-1:0] prp_pend_state_flat,
    input logic [PEND_NUM*8-1:0]     prp_pend_ctx_flat,
    input logic [PEND_NUM-1:0]       prp_pend_owner_flat
);

  localparam logic [PST_W-1:0] PST_FREE = 3'd0;
  localparam logic [PST_W-1:0] PST_LOOK = 3'd1;
  localparam logic [PST_W-1:0] PST_BUSY = 3'd2;
  localparam logic [PST_W-1:0] PST_WAIT = 3'd3;
  localparam logic [PST_W-1:0] PST_FILL = 3'd4;

  localparam int S1 = 0;
  localparam int S4 = 3;
  localparam int S5 = 4;

  localparam logic [14:0] STS_DATA_XFER  = 15'h0004;
  localparam logic [14:0] STS_PRP_OFFSET = 15'h4013;

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  csh_vr_chk #(
      .WIDTH(8 + 6 + 16 + 1 + 19 + 7 + 512)
  ) u_disp_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_disp_valid),
      .ready(cmd_disp_ready),
      .data ({cmd_disp_ctx, cmd_disp_sqid, cmd_disp_seq, cmd_disp_fw, cmd_disp_len, cmd_disp_chunks,
              cmd_disp_sqe})
  );

  csh_vr_chk #(
      .WIDTH(8 + 16 + 16)
  ) u_bedesc_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(prp_bedesc_valid),
      .ready(prp_bedesc_ready),
      .data ({prp_bedesc_ctx, prp_bedesc_cid, prp_bedesc_seq})
  );

  csh_vr_chk #(
      .WIDTH(8 + 16)
  ) u_mbox_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(prp_mbox_valid),
      .ready(prp_mbox_ready),
      .data ({prp_mbox_ctx, prp_mbox_seq})
  );

  csh_vr_chk #(
      .WIDTH(8 + 6 + 13 + 19 + 1)
  ) u_chunk_in_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_chunk_valid),
      .ready(cmd_chunk_ready),
      .data ({cmd_chunk_ctx, cmd_chunk_chunk, cmd_chunk_nbytes, cmd_chunk_total_len, cmd_chunk_skip})
  );

  csh_vr_chk #(
      .WIDTH(8 + 6 + 13 + 1 + 15 + 64 + 13 + 64)
  ) u_chunk_out_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(prp_chunk_valid),
      .ready(prp_chunk_ready),
      .data ({prp_chunk_ctx, prp_chunk_chunk, prp_chunk_nbytes, prp_chunk_skip, prp_chunk_status,
              prp_chunk_seg0_addr, prp_chunk_seg0_len, prp_chunk_seg1_addr})
  );

  // A list read is a handshake that may be withdrawn, but only once the
  // error flag of its context is set
  wire [CTX_AW-1:0] hrd_ctx = prp_hrd_cookie[CTX_AW-1:0];

  a_hrd_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(prp_hrd_valid))
  else $error("csh_prp_chk: list read valid is X or Z");

  a_hrd_held_unless_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_hrd_valid && !prp_hrd_ready && !cmd_ctx_err[hrd_ctx] |=> prp_hrd_valid)
  else $error("csh_prp_chk: list read withdrawn although context %0d has no error recorded", $past(hrd_ctx));

  // The request register samples the flag every cycle, so a waiting read
  // whose flag is set is withdrawn in the next cycle
  a_hrd_withdrawn_when_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_hrd_valid && !prp_hrd_ready && cmd_ctx_err[hrd_ctx] |=> !prp_hrd_valid)
  else $error("csh_prp_chk: list read of context %0d still offered after its error was seen", $past(hrd_ctx));

  a_hrd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_hrd_valid && !prp_hrd_ready |=>
                   !prp_hrd_valid || $stable({prp_hrd_addr, prp_hrd_beats, prp_hrd_cookie}))
  else $error("csh_prp_chk: list read changed while waiting");

  a_hrd_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !prp_hrd_valid)
  else $error("csh_prp_chk: list read offered in reset");

  a_bedesc_mbox_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(prp_bedesc_valid && prp_mbox_valid))
  else $error("csh_prp_chk: descriptor and mailbox entry offered together");

  a_flush_no_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_bedesc_valid && (prp_bedesc_opcode == 8'h00) |->
                   (prp_bedesc_slba == 64'd0) && (prp_bedesc_nlb == 16'd0))
  else $error("csh_prp_chk: Flush descriptor with SLBA %h NLB %h", prp_bedesc_slba, prp_bedesc_nlb);

  // ----------------------------------------------------------------------------
  // Row written before the entry is released
  // ----------------------------------------------------------------------------
  // A context is open from the first cycle its dispatch is seen until the
  // walker writes its row. No row of an open context may be read.
  logic [NUM_CTX-1:0] row_open;
  logic               disp_row_done;

  wire disp_seen_now = cmd_disp_valid && !disp_row_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_open      <= '0;
      disp_row_done <= 1'b0;
    end else begin
      if (prp_disp_write) begin
        row_open[prp_ptr_addr] <= 1'b0;
        disp_row_done          <= 1'b1;
      end else if (disp_seen_now) begin
        row_open[cmd_disp_ctx[CTX_AW-1:0]] <= 1'b1;
      end

      if (cmd_disp_valid && cmd_disp_ready) begin
        disp_row_done <= 1'b0;
      end
    end
  end

  function automatic logic ctx_open(input logic [CTX_AW-1:0] addr);
    ctx_open = row_open[addr] || (disp_seen_now && (cmd_disp_ctx[CTX_AW-1:0] == addr));
  endfunction

  wire ptr_read = prp_ptr_ce && !prp_ptr_we;
  wire win_read = (prp_bank0_ce && !prp_bank0_we) || (prp_bank1_ce && !prp_bank1_we) ||
                  (prp_next_ce && !prp_next_we);
  wire land_write = (prp_bank0_we || prp_bank1_we || prp_next_we) && !prp_disp_write;

  a_no_pointer_read_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) ptr_read |-> !ctx_open(prp_ptr_addr))
  else $error("csh_prp_chk: PRP row of context %0d read before its row write", prp_ptr_addr);

  a_no_window_read_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) win_read |-> !ctx_open(prp_win_addr))
  else $error("csh_prp_chk: window of context %0d read before its row write", prp_win_addr);

  a_no_fill_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) land_write |-> !ctx_open(prp_win_addr))
  else $error("csh_prp_chk: list data landed for context %0d before its row write", prp_win_addr);

  a_bedesc_after_row :
  assert property (@(posedge clk) disable iff (!rst_n) prp_bedesc_valid |-> disp_row_done)
  else $error("csh_prp_chk: descriptor offered before the PRP row write");

  a_mbox_after_row :
  assert property (@(posedge clk) disable iff (!rst_n) prp_mbox_valid |-> disp_row_done)
  else $error("csh_prp_chk: mailbox entry offered before the PRP row write");

  a_row_write_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_disp_write |-> prp_ptr_ce && prp_ptr_we && prp_bank0_we && prp_bank1_we && prp_next_we &&
                                      (prp_ptr_addr == cmd_disp_ctx[CTX_AW-1:0]) &&
                                      (prp_win_addr == cmd_disp_ctx[CTX_AW-1:0]) &&
                                      (prp_ptr_wdata == {cmd_disp_sqe[319:256], cmd_disp_sqe[255:192]}))
  else $error("csh_prp_chk: dispatch row write incomplete or wrong");

  a_row_write_only_for_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n) prp_disp_write |-> disp_seen_now)
  else $error("csh_prp_chk: row written twice for one dispatch");

  // ----------------------------------------------------------------------------
  // Pending table
  // ----------------------------------------------------------------------------
  function automatic logic [PST_W-1:0] pend_state(input int entry);
    pend_state = prp_pend_state_flat[entry*PST_W+:PST_W];
  endfunction

  function automatic logic [7:0] pend_ctx(input int entry);
    pend_ctx = prp_pend_ctx_flat[entry*8+:8];
  endfunction

  logic one_fill_per_ctx;
  int   busy_count;
  int   free_count;

  always_comb begin
    one_fill_per_ctx = 1'b1;
    busy_count       = 0;
    free_count       = 0;
    for (int i = 0; i < PEND_NUM; i++) begin
      if (pend_state(i) == PST_BUSY) busy_count++;
      if (pend_state(i) == PST_FREE) free_count++;
      for (int j = i + 1; j < PEND_NUM; j++) begin
        if ((pend_state(i) == PST_FILL) && (pend_state(j) == PST_FILL) && (pend_ctx(i) == pend_ctx(j))) begin
          one_fill_per_ctx = 1'b0;
        end
      end
    end
  end

  a_one_fill_per_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) one_fill_per_ctx)
  else $error("csh_prp_chk: two list fills outstanding for one context");

  a_ready_means_free :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_chunk_ready |-> (free_count != 0))
  else $error("csh_prp_chk: chunk taken with no free entry");

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(dma_prp_rsp_valid))
  else $error("csh_prp_chk: list response valid is X or Z");

  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cmd_chunk_ready && !cmd_disp_ready)
  else $error("csh_prp_chk: a ready is high in reset");

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({prp_eng_out, prp_eng_fill, prp_eng_wait}))
  else $error("csh_prp_chk: engine took two outcomes at once");

  a_skip_never_fetches :
  assert property (@(posedge clk) disable iff (!rst_n) prp_eng_fill |-> !prp_eng_skip)
  else $error("csh_prp_chk: skip chunk started a list read");

  // ----------------------------------------------------------------------------
  // Lookup pipeline
  // ----------------------------------------------------------------------------
  function automatic logic [PEND_W-1:0] pipe_index(input int stage);
    pipe_index = prp_pipe_index[stage*PEND_W+:PEND_W];
  endfunction

  // Stage indexes go through wires, because a coverage build refuses $past
  // of a function call
  logic [PEND_W-1:0] s1_index;
  logic [PEND_W-1:0] s5_index;

  assign s1_index = pipe_index(S1);
  assign s5_index = pipe_index(S5);

  logic stages_own_busy;
  logic stages_distinct;
  logic one_owner_per_ctx;
  logic waiters_covered;
  logic disp_ctx_idle;
  logic later_past_window;

  always_comb begin
    stages_own_busy   = 1'b1;
    stages_distinct   = 1'b1;
    one_owner_per_ctx = 1'b1;
    waiters_covered   = 1'b1;
    disp_ctx_idle     = 1'b1;
    for (int s = 0; s < STAGES; s++) begin
      if (prp_pipe_valid[s] && (pend_state(int'(pipe_index(s))) != PST_BUSY)) stages_own_busy = 1'b0;
      for (int t = s + 1; t < STAGES; t++) begin
        if (prp_pipe_valid[s] && prp_pipe_valid[t] && (pipe_index(s) == pipe_index(t))) stages_distinct = 1'b0;
      end
    end
    for (int i = 0; i < PEND_NUM; i++) begin
      logic covered;
      covered = 1'b0;
      if ((pend_state(i) != PST_FREE) && (pend_ctx(i) == cmd_disp_ctx)) disp_ctx_idle = 1'b0;
      for (int j = 0; j < PEND_NUM; j++) begin
        if ((j != i) && (pend_ctx(i) == pend_ctx(j)) &&
            ((pend_state(j) == PST_FILL) || prp_pend_owner_flat[j])) begin
          covered = 1'b1;
          if ((j > i) && ((pend_state(i) == PST_FILL) || prp_pend_owner_flat[i])) one_owner_per_ctx = 1'b0;
        end
      end
      if ((pend_state(i) == PST_WAIT) && !covered) waiters_covered = 1'b0;
    end
    later_past_window = prp_pipe_valid[S4] && (pend_ctx(int'(pipe_index(S4))) == pend_ctx(int'(prp_eng_index)));
  end

  wire s5_stall = prp_pipe_valid[S5] && !(prp_eng_out || prp_eng_fill || prp_eng_wait);

  a_busy_in_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n) busy_count == $countones(prp_pipe_valid))
  else $error("csh_prp_chk: %0d entries busy with %0d stages valid", busy_count, $countones(prp_pipe_valid));

  a_stage_entry_busy :
  assert property (@(posedge clk) disable iff (!rst_n) stages_own_busy && stages_distinct)
  else $error("csh_prp_chk: a stage holds an entry that is not busy or is held twice");

  a_take_open :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_look_take |-> prp_look_open && (pend_state(int'(prp_look_index)) == PST_LOOK))
  else $error("csh_prp_chk: lookup taken into a held pipeline or from a non-waiting entry");

  // Each RAM row is used exactly in the cycle after its read
  a_s1_after_pointer_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_pipe_valid[S1] |-> $past(ptr_read) &&
                                          ($past(prp_ptr_addr) == CTX_AW'(pend_ctx(int'(pipe_index(S1))))))
  else $error("csh_prp_chk: S1 without the pointer row of its context");

  a_s4_after_window_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_pipe_valid[S4] |-> $past(prp_win_read_s3) && $past(win_read) && !$past(land_write) &&
                                          ($past(prp_win_addr) == CTX_AW'(pend_ctx(int'(pipe_index(S4))))))
  else $error("csh_prp_chk: S4 without the window of its context");

  a_window_read_yields :
  assert property (@(posedge clk) disable iff (!rst_n) prp_win_read_s3 |-> !prp_land_busy && !prp_disp_write)
  else $error("csh_prp_chk: window read beside a landing or a dispatch");

  a_dispatch_context_idle :
  assert property (@(posedge clk) disable iff (!rst_n) prp_disp_write |-> disp_ctx_idle)
  else $error("csh_prp_chk: row of context %0d rewritten while a chunk of it is inside", cmd_disp_ctx);

  a_decision_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s5_stall |=> prp_pipe_valid[S5] && (s5_index == $past(s5_index)))
  else $error("csh_prp_chk: stalled decision stage lost its chunk");

  a_no_read_into_stall :
  assert property (@(posedge clk) disable iff (!rst_n) prp_win_read_s3 |-> !s5_stall)
  else $error("csh_prp_chk: window read while the decision stage stalls");

  a_s4_sent_back :
  assert property (@(posedge clk) disable iff (!rst_n) prp_rep_s4 == (prp_pipe_valid[S4] && s5_stall))
  else $error("csh_prp_chk: S4 chunk kept or sent back wrongly");

  a_s1_sent_back :
  assert property (@(posedge clk) disable iff (!rst_n) prp_rep_s1 |-> prp_pipe_valid[S1] && !prp_look_open)
  else $error("csh_prp_chk: S1 chunk sent back while the pipeline moves");

  a_no_take_before_landing :
  assert property (@(posedge clk) disable iff (!rst_n) prp_land_busy |-> !prp_pipe_valid[S1])
  else $error("csh_prp_chk: chunk in S1 beside a landing beat");

  a_sent_back_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_rep_s1 |=> (pend_state(int'($past(s1_index))) == PST_LOOK))
  else $error("csh_prp_chk: S1 chunk sent back did not return to the table");

  a_out_into_free :
  assert property (@(posedge clk) disable iff (!rst_n) prp_eng_out |-> !prp_chunk_valid || prp_chunk_ready)
  else $error("csh_prp_chk: chunk passed into a full output register");

  a_fill_into_free :
  assert property (@(posedge clk) disable iff (!rst_n) prp_eng_fill |-> !prp_hrd_valid || prp_hrd_ready)
  else $error("csh_prp_chk: list read passed into a full request register");

  a_wait_only_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (prp_eng_wait || prp_eng_fill) |-> (prp_eng_wait == prp_eng_blocked))
  else $error("csh_prp_chk: miss waited without a blocker or filled beside one");

  // One entry of a context at a time may fill or own the window, and every
  // waiting entry has such an entry to wake it
  a_one_owner_per_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) one_owner_per_ctx)
  else $error("csh_prp_chk: two entries of one context fill or own the window");

  a_waiter_has_owner :
  assert property (@(posedge clk) disable iff (!rst_n) waiters_covered)
  else $error("csh_prp_chk: waiting entry with no fill or owner of its context to wake it");

  // ----------------------------------------------------------------------------
  // Recorded-error window
  // ----------------------------------------------------------------------------
  // The flag of a context is seen from cycle r + 1. A list read taken in
  // cycle g has its AR first asserted at g + 1 at the earliest, which must lie
  // before r + ERR_STOP.
  localparam int ERR_STOP = 8;

  logic [3:0] err_age[NUM_CTX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) err_age[c] <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        err_age[c] <= !cmd_ctx_err[c] ? 4'd0 : (err_age[c] == 4'hF) ? 4'hF : err_age[c] + 4'd1;
      end
    end
  end

  a_hrd_in_error_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_hrd_valid && prp_hrd_ready && cmd_ctx_err[hrd_ctx] |->
                   (int'(err_age[hrd_ctx]) + 2 < ERR_STOP))
  else $error("csh_prp_chk: list read of context %0d taken %0d cycles after its error was recorded", hrd_ctx,
              int'(err_age[hrd_ctx]) + 1);

  a_skip_no_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_chunk_valid && prp_chunk_skip |-> (prp_chunk_seg0_addr == 64'h0) && (prp_chunk_seg1_addr == 64'h0))
  else $error("csh_prp_chk: skipped chunk carries a host segment");

  c_hrd_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n) prp_hrd_valid && !prp_hrd_ready ##1 !prp_hrd_valid);

  // ----------------------------------------------------------------------------
  // List reads and their responses
  // ----------------------------------------------------------------------------
  logic [PEND_NUM-1:0] outstanding;
  logic [4:0]          req_beats [PEND_NUM];
  logic [4:0]          next_beat [PEND_NUM];

  wire hrd_take = prp_hrd_valid && prp_hrd_ready;
  wire [PEND_W-1:0] rsp_index = dma_rsp_cookie[8+:PEND_W];
  wire [PEND_W-1:0] hrd_index = prp_hrd_cookie[8+:PEND_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      for (int i = 0; i < PEND_NUM; i++) begin
        req_beats[i] <= '0;
        next_beat[i] <= '0;
      end
    end else begin
      if (hrd_take) begin
        outstanding[hrd_index] <= 1'b1;
        req_beats[hrd_index]   <= prp_hrd_beats;
        next_beat[hrd_index]   <= '0;
      end
      if (dma_prp_rsp_valid) begin
        next_beat[rsp_index] <= next_beat[rsp_index] + 1'b1;
        if (dma_rsp_last) begin
          outstanding[rsp_index] <= 1'b0;
        end
      end
    end
  end

  a_hrd_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_hrd_valid |-> (prp_hrd_beats inside {5'd1, 5'd2}) && (prp_hrd_addr[4:0] == 5'd0) &&
                                     ({1'b0, prp_hrd_addr[11:5]} + {3'b000, prp_hrd_beats} <= 8'd128))
  else $error("csh_prp_chk: list read %h of %0d beats is misaligned or crosses a page", prp_hrd_addr,
              prp_hrd_beats);

  a_hrd_owner_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_hrd_valid |-> (int'(hrd_index) < PEND_NUM) && (pend_state(int'(hrd_index)) == PST_FILL) &&
                                     !outstanding[hrd_index])
  else $error("csh_prp_chk: list read cookie %0d does not belong to a filling entry", prp_hrd_cookie);

  a_hrd_carries_context :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_hrd_valid |-> (prp_hrd_cookie[7:0] == pend_ctx(int'(hrd_index))))
  else $error("csh_prp_chk: list read cookie %h does not carry context %0d", prp_hrd_cookie,
              pend_ctx(int'(hrd_index)));

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_prp_rsp_valid |-> (int'(rsp_index) < PEND_NUM) && outstanding[rsp_index] &&
                                         (pend_state(int'(rsp_index)) == PST_FILL))
  else $error("csh_prp_chk: list response for cookie %0d with no read outstanding", dma_rsp_cookie);

  a_rsp_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_prp_rsp_valid && outstanding[rsp_index] |->
                   ({1'b0, dma_rsp_beat} == next_beat[rsp_index]) &&
                   (dma_rsp_last == ({1'b0, dma_rsp_beat} == req_beats[rsp_index] - 1'b1)))
  else $error("csh_prp_chk: list response beat %0d out of order or last misplaced", dma_rsp_beat);

  a_chunk_not_out_while_reading :
  assert property (@(posedge clk) disable iff (!rst_n) prp_eng_out |-> !outstanding[prp_eng_index])
  else $error("csh_prp_chk: chunk passed on while its list read is outstanding");

  // ----------------------------------------------------------------------------
  // Resolved chunks
  // ----------------------------------------------------------------------------
  wire [12:0] seg0_end = {1'b0, prp_chunk_seg0_addr[11:0]} + prp_chunk_seg0_len;

  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_chunk_valid |-> (prp_chunk_status inside {15'h0000, STS_DATA_XFER, STS_PRP_OFFSET}))
  else $error("csh_prp_chk: unexpected chunk status %h", prp_chunk_status);

  a_error_skips :
  assert property (@(posedge clk) disable iff (!rst_n) prp_chunk_valid && (prp_chunk_status != 0) |-> prp_chunk_skip)
  else $error("csh_prp_chk: failed chunk without skip");

  a_seg0_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_chunk_valid && !prp_chunk_skip && (prp_chunk_nbytes != 0) |->
                   (prp_chunk_seg0_len != 0) && (prp_chunk_seg0_len <= prp_chunk_nbytes) && (seg0_end <= 13'd4096))
  else $error("csh_prp_chk: segment 0 empty, too long or crossing a page");

  a_seg1_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_chunk_valid && !prp_chunk_skip && (prp_chunk_seg0_len < prp_chunk_nbytes) |->
                   (seg0_end == 13'd4096) && (prp_chunk_seg1_addr[11:0] == 12'h000))
  else $error("csh_prp_chk: segment 1 does not start a page right after segment 0");

  // ----------------------------------------------------------------------------
  // Chunk conservation
  // ----------------------------------------------------------------------------
  int inside_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_count <= 0;
    end else begin
      inside_count <= inside_count + int'(cmd_chunk_valid && cmd_chunk_ready) -
                      int'(prp_chunk_valid && prp_chunk_ready);
    end
  end

  a_chunks_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (inside_count >= 0) && (inside_count <= PEND_NUM + 1) &&
                   (inside_count == (PEND_NUM - free_count) + int'(prp_chunk_valid)))
  else $error("csh_prp_chk: %0d chunks inside does not match the table", inside_count);

  // ----------------------------------------------------------------------------
  // Cover points
  // ----------------------------------------------------------------------------
  c_fill : cover property (@(posedge clk) disable iff (!rst_n) prp_eng_fill);
  c_wait : cover property (@(posedge clk) disable iff (!rst_n) prp_eng_wait);
  c_chain_read :
  cover property (@(posedge clk) disable iff (!rst_n)
                  hrd_take && (prp_hrd_addr[11:0] == 12'hFE0) && (prp_hrd_beats == 5'd1));
  c_two_reads : cover property (@(posedge clk) disable iff (!rst_n) $countones(outstanding) >= 2);
  c_table_full : cover property (@(posedge clk) disable iff (!rst_n) cmd_chunk_valid && !cmd_chunk_ready);
  c_host_error :
  cover property (@(posedge clk) disable iff (!rst_n)
                  prp_chunk_valid && prp_chunk_ready && (prp_chunk_status == STS_DATA_XFER));
  c_offset_error :
  cover property (@(posedge clk) disable iff (!rst_n)
                  prp_chunk_valid && prp_chunk_ready && (prp_chunk_status == STS_PRP_OFFSET));
  c_two_segments :
  cover property (@(posedge clk) disable iff (!rst_n)
                  prp_chunk_valid && prp_chunk_ready && !prp_chunk_skip && (prp_chunk_seg0_len < prp_chunk_nbytes));
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
                  prp_look_take ##1 prp_look_take ##1 prp_look_take ##1 prp_look_take);
  c_full_stall : cover property (@(posedge clk) disable iff (!rst_n) s5_stall && (busy_count == PEND_NUM));
  c_s4_sent_back : cover property (@(posedge clk) disable iff (!rst_n) prp_rep_s4);
  c_s1_sent_back : cover property (@(posedge clk) disable iff (!rst_n) prp_rep_s1);
  c_dispatch_in_flight : cover property (@(posedge clk) disable iff (!rst_n) prp_disp_write && (|prp_pipe_valid));
  c_fill_past_window : cover property (@(posedge clk) disable iff (!rst_n) prp_eng_fill && later_past_window);
  c_dispatch_behind_landing :
  cover property (@(posedge clk) disable iff (!rst_n) disp_seen_now && land_write);

endmodule
