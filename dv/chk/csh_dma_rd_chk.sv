// ============================================================================
// csh_dma_rd_chk.sv
// Checker bound into csh_dma_rd
// ============================================================================

module csh_dma_rd_chk #(
    parameter int NUM_TAGS  = 32,
    parameter int DATA_TAGS = 28,
    parameter int CHUNKS    = 8,
    parameter int REQ_W     = 97,
    parameter int NUM_CTX   = 256,
    parameter int ENTRY_LSB = 26
) (
    input logic clk,
    input logic rst_n,

    // Host AR and R
    input logic        m_axi_host_arvalid,
    input logic        m_axi_host_arready,
    input logic [ 4:0] m_axi_host_arid,
    input logic [63:0] m_axi_host_araddr,
    input logic [ 7:0] m_axi_host_arlen,
    input logic [ 2:0] m_axi_host_arsize,
    input logic [ 1:0] m_axi_host_arburst,
    input logic        m_axi_host_rvalid,
    input logic        m_axi_host_rready,
    input logic [ 4:0] m_axi_host_rid,
    input logic [ 1:0] m_axi_host_rresp,
    input logic        m_axi_host_rlast,

    // Buffer AW, W and B
    input logic        m_axi_buf_awvalid,
    input logic        m_axi_buf_awready,
    input logic [31:0] m_axi_buf_awaddr,
    input logic [ 7:0] m_axi_buf_awlen,
    input logic [ 2:0] m_axi_buf_awsize,
    input logic [ 1:0] m_axi_buf_awburst,
    input logic        m_axi_buf_wvalid,
    input logic        m_axi_buf_wready,
    input logic [31:0] m_axi_buf_wstrb,
    input logic        m_axi_buf_wlast,
    input logic        m_axi_buf_bvalid,
    input logic        m_axi_buf_bready,
    input logic [ 1:0] m_axi_buf_bresp,

    // Requesters and responses
    input logic        fetch_hrd_valid,
    input logic        fetch_hrd_ready,
    input logic [63:0] fetch_hrd_addr,
    input logic [ 4:0] fetch_hrd_beats,
    input logic [ 9:0] fetch_hrd_cookie,
    input logic        prp_hrd_valid,
    input logic        prp_hrd_ready,
    input logic [63:0] prp_hrd_addr,
    input logic [ 4:0] prp_hrd_beats,
    input logic [ 9:0] prp_hrd_cookie,
    input logic        dma_fetch_rsp_valid,
    input logic        dma_prp_rsp_valid,

    // Chunks, returns and events
    input logic        dma_rd_chunk_valid,
    input logic        dma_rd_chunk_ready,
    input logic [ 7:0] dma_rd_chunk_ctx,
    input logic [31:0] dma_rd_chunk_buf_addr,
    input logic [12:0] dma_rd_chunk_nbytes,
    input logic        dma_rd_chunk_fw,
    input logic        dma_rd_chunk_skip,
    input logic [63:0] dma_rd_chunk_seg0_addr,
    input logic [12:0] dma_rd_chunk_seg0_len,
    input logic [63:0] dma_rd_chunk_seg1_addr,
    input logic        dma_rd_ret_valid,
    input logic        dma_rd_ret_ready,
    input logic [ 7:0] dma_rd_ret_ctx,
    input logic [14:0] dma_rd_ret_status,
    input logic        dma_rd_err_valid,
    input logic        dma_rd_err_ready,
    input logic [ 2:0] dma_rd_err_kind,
    input logic [63:0] dma_rd_err_addr,
    input logic        dma_rd_idle,

    // Internal state
    input logic                chunk_req_valid,
    input logic                chunk_req_ready,
    input logic [   REQ_W-1:0] chunk_req_data,
    input logic [ NUM_CTX-1:0] cmd_ctx_err,
    input logic [CHUNKS*8-1:0] chunk_ctx_flat,
    input logic                tag_grant_valid,
    input logic [         2:0] tag_grant_entry,
    input logic [NUM_TAGS-1:0] tag_busy,
    input logic [         5:0] tag_data_count,
    input logic                land_free_valid,
    input logic [         4:0] land_free_tag,
    input logic                land_done_valid,
    input logic [         2:0] land_done_entry,
    input logic                land_beat_valid,
    input logic [         2:0] land_beat_entry,
    input logic                land_bresp_valid,
    input logic [         2:0] land_bresp_entry,
    input logic [         4:0] land_bresp_beats,
    input logic                wfifo_push,
    input logic                wfifo_in_ready,
    input logic                awfifo_push,
    input logic                awfifo_in_ready,
    input logic                err_push,
    input logic                err_in_ready,
    input logic                bord_push,
    input logic                bord_in_ready,
    input logic                bord_out_valid,
    input logic                slot_flush,
    input logic                residue_bypass
);

  // ----------------------------------------------------------------------------
  // Reset
  // ----------------------------------------------------------------------------
  wire out_valids = m_axi_host_arvalid || m_axi_buf_awvalid || m_axi_buf_wvalid ||
                    dma_fetch_rsp_valid || dma_prp_rsp_valid || dma_rd_ret_valid || dma_rd_err_valid;
  wire out_readies = m_axi_host_rready || m_axi_buf_bready || fetch_hrd_ready || prp_hrd_ready ||
                     dma_rd_chunk_ready;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !out_valids && !out_readies)
  else $error("csh_dma_rd_chk: valid or ready output high in reset");

  // Readies rise from a flop set by the first clock edge after release
  a_release_ready :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !out_readies)
  else $error("csh_dma_rd_chk: ready output high in the first cycle after reset");

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  csh_vr_chk #(
      .WIDTH(64 + 5 + 10)
  ) u_fetch_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fetch_hrd_valid),
      .ready(fetch_hrd_ready),
      .data ({fetch_hrd_addr, fetch_hrd_beats, fetch_hrd_cookie})
  );

  // List reads and data requests may be withdrawn, but only once the error
  // flag of their context is set
  localparam int CTX_AW = $clog2(NUM_CTX);

  wire [CTX_AW-1:0] prp_ctx = prp_hrd_cookie[CTX_AW-1:0];
  wire [       2:0] req_entry = chunk_req_data[ENTRY_LSB+:3];
  wire [       7:0] req_ctx8 = chunk_ctx_flat[req_entry*8+:8];
  wire [CTX_AW-1:0] req_ctx = req_ctx8[CTX_AW-1:0];

  a_prp_held_unless_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_hrd_valid && !prp_hrd_ready && !cmd_ctx_err[prp_ctx] |=> prp_hrd_valid)
  else $error("csh_dma_rd_chk: list read withdrawn without an error recorded");

  a_prp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_hrd_valid && !prp_hrd_ready |=>
                   !prp_hrd_valid || $stable({prp_hrd_addr, prp_hrd_beats, prp_hrd_cookie}))
  else $error("csh_dma_rd_chk: list read changed while waiting");

  // A list read is taken only in a cycle in which a tag is free and the AR
  // register is empty, and that register loads it, so csh_dma keeps no list
  // read of its own
  logic                prp_take_q;
  logic [        63:0] prp_take_addr_q;
  logic [         4:0] prp_take_beats_q;
  logic [NUM_TAGS-1:0] prp_take_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prp_take_q       <= 1'b0;
      prp_take_addr_q  <= '0;
      prp_take_beats_q <= '0;
      prp_take_busy_q  <= '0;
    end else begin
      prp_take_q       <= prp_hrd_valid && prp_hrd_ready;
      prp_take_addr_q  <= prp_hrd_addr;
      prp_take_beats_q <= prp_hrd_beats;
      prp_take_busy_q  <= tag_busy;
    end
  end

  a_prp_ready_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) prp_hrd_ready |-> prp_hrd_valid)
  else $error("csh_dma_rd_chk: list read ready without a request");

  a_prp_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_hrd_valid && prp_hrd_ready |-> !m_axi_host_arvalid && !(&tag_busy))
  else $error("csh_dma_rd_chk: list read taken with the AR register full or no tag free");

  a_prp_take_loads_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_take_q |-> m_axi_host_arvalid && !prp_take_busy_q[m_axi_host_arid] &&
                                  (m_axi_host_araddr == prp_take_addr_q) &&
                                  (m_axi_host_arlen == 8'(prp_take_beats_q - 5'd1)))
  else $error("csh_dma_rd_chk: list read at %h taken, AR at %h in the next cycle", prp_take_addr_q,
              m_axi_host_araddr);

  a_req_held_unless_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chunk_req_valid && !chunk_req_ready && !cmd_ctx_err[req_ctx] |=> chunk_req_valid)
  else $error("csh_dma_rd_chk: data request withdrawn without an error recorded");

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chunk_req_valid && !chunk_req_ready |=> !chunk_req_valid || $stable(chunk_req_data))
  else $error("csh_dma_rd_chk: data request changed while waiting");

  csh_vr_chk #(
      .WIDTH(8 + 32 + 13 + 1 + 64 + 13 + 64)
  ) u_chunk_vr (
      .clk(clk),
      .rst_n(rst_n),
      .valid(dma_rd_chunk_valid),
      .ready(dma_rd_chunk_ready),
      .data({
        dma_rd_chunk_ctx,
        dma_rd_chunk_buf_addr,
        dma_rd_chunk_nbytes,
        dma_rd_chunk_skip,
        dma_rd_chunk_seg0_addr,
        dma_rd_chunk_seg0_len,
        dma_rd_chunk_seg1_addr
      })
  );

  csh_vr_chk #(
      .WIDTH(8 + 15)
  ) u_ret_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dma_rd_ret_valid),
      .ready(dma_rd_ret_ready),
      .data ({dma_rd_ret_ctx, dma_rd_ret_status})
  );

  csh_vr_chk #(
      .WIDTH(3 + 64)
  ) u_err_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dma_rd_err_valid),
      .ready(dma_rd_err_ready),
      .data ({dma_rd_err_kind, dma_rd_err_addr})
  );

  csh_vr_chk #(
      .WIDTH(5 + 64 + 8)
  ) u_ar_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_host_arvalid),
      .ready(m_axi_host_arready),
      .data ({m_axi_host_arid, m_axi_host_araddr, m_axi_host_arlen})
  );

  csh_vr_chk #(
      .WIDTH(32 + 8)
  ) u_aw_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_buf_awvalid),
      .ready(m_axi_buf_awready),
      .data ({m_axi_buf_awaddr, m_axi_buf_awlen})
  );

  csh_vr_chk #(
      .WIDTH(32 + 1)
  ) u_w_vr (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_buf_wvalid),
      .ready(m_axi_buf_wready),
      .data ({m_axi_buf_wstrb, m_axi_buf_wlast})
  );


  // ----------------------------------------------------------------------------
  // Chunk input rules
  // ----------------------------------------------------------------------------
  a_chunk_seg0_len :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_rd_chunk_valid && !dma_rd_chunk_skip |-> dma_rd_chunk_seg0_len <= dma_rd_chunk_nbytes)
  else
    $error(
        "csh_dma_rd_chk: seg0_len %0d above nbytes %0d", dma_rd_chunk_seg0_len, dma_rd_chunk_nbytes
    );

  // Segments start on a dword. Only a firmware request may end inside a dword,
  // so its segment 0 is a dword multiple unless the request ends in it.
  a_chunk_dword :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_rd_chunk_valid && !dma_rd_chunk_skip |->
                   (dma_rd_chunk_seg0_addr[1:0] == 2'b00) && (dma_rd_chunk_seg1_addr[1:0] == 2'b00) &&
                   (dma_rd_chunk_fw || (dma_rd_chunk_nbytes[1:0] == 2'b00)) &&
                   ((dma_rd_chunk_seg0_len[1:0] == 2'b00) ||
                    (dma_rd_chunk_fw && (dma_rd_chunk_seg0_len == dma_rd_chunk_nbytes))))
  else $error("csh_dma_rd_chk: chunk segment not dword aligned, or chunk end inside a dword");

  a_chunk_page :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_rd_chunk_valid |-> (dma_rd_chunk_buf_addr[11:0] == 12'h000) && (dma_rd_chunk_nbytes <= 13'd4096))
  else $error("csh_dma_rd_chk: chunk buffer address not 4 KiB aligned or too long");

  a_chunk_seg_pages :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_rd_chunk_valid && !dma_rd_chunk_skip && (dma_rd_chunk_seg0_len <= dma_rd_chunk_nbytes) |->
      ({1'b0, dma_rd_chunk_seg0_addr[11:0]} + dma_rd_chunk_seg0_len <= 13'd4096) &&
      ({1'b0, dma_rd_chunk_seg1_addr[11:0]} + (dma_rd_chunk_nbytes - dma_rd_chunk_seg0_len) <= 13'd4096))
  else $error("csh_dma_rd_chk: a chunk segment crosses a host page");

  a_fetch_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_hrd_valid |-> (fetch_hrd_beats != 5'd0) && (fetch_hrd_beats <= 5'd16))
  else $error("csh_dma_rd_chk: fetch read of %0d beats", fetch_hrd_beats);

  a_prp_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      prp_hrd_valid |-> (prp_hrd_beats != 5'd0) && (prp_hrd_beats <= 5'd16))
  else $error("csh_dma_rd_chk: PRP list read of %0d beats", prp_hrd_beats);

  // ----------------------------------------------------------------------------
  // AR rules
  // ----------------------------------------------------------------------------
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_host_arvalid |-> (m_axi_host_arsize == 3'd5) && (m_axi_host_arburst == 2'b01) &&
                   (m_axi_host_arlen <= 8'd15))
  else
    $error(
        "csh_dma_rd_chk: AR size %0d burst %0d len %0d",
        m_axi_host_arsize,
        m_axi_host_arburst,
        m_axi_host_arlen
    );

  a_ar_no_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_host_arvalid |-> ({1'b0, m_axi_host_araddr[11:5]} + m_axi_host_arlen) < 9'd128)
  else
    $error("csh_dma_rd_chk: AR at %h len %0d crosses 4 KiB", m_axi_host_araddr, m_axi_host_arlen);

  a_ar_tag_busy :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_host_arvalid |-> tag_busy[m_axi_host_arid])
  else $error("csh_dma_rd_chk: AR with tag %0d not allocated", m_axi_host_arid);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        fetch_hrd_valid && fetch_hrd_ready,
        prp_hrd_valid && prp_hrd_ready,
        chunk_req_valid && chunk_req_ready
      }
  ))
  else $error("csh_dma_rd_chk: more than one read granted in a cycle");

  // ----------------------------------------------------------------------------
  // Tags
  // ----------------------------------------------------------------------------
  a_data_tags :
  assert property (@(posedge clk) disable iff (!rst_n) tag_data_count <= 6'(DATA_TAGS))
  else $error("csh_dma_rd_chk: %0d data tags in use", tag_data_count);

  a_data_tags_busy :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(tag_data_count) <= $countones(tag_busy))
  else $error("csh_dma_rd_chk: data tag count above busy tags");

  a_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n) land_free_valid |-> tag_busy[land_free_tag])
  else $error("csh_dma_rd_chk: tag %0d freed while free", land_free_tag);

  a_r_tag_busy :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_host_rvalid |-> tag_busy[m_axi_host_rid])
  else $error("csh_dma_rd_chk: R beat for tag %0d not in use", m_axi_host_rid);

  a_rsp_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(dma_fetch_rsp_valid && dma_prp_rsp_valid))
  else $error("csh_dma_rd_chk: fetch and PRP response in one cycle");

  // ----------------------------------------------------------------------------
  // Buffer bursts
  // ----------------------------------------------------------------------------
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_buf_awvalid |-> (m_axi_buf_awsize == 3'd5) && (m_axi_buf_awburst == 2'b01) &&
                   (m_axi_buf_awlen <= 8'd15) && (m_axi_buf_awaddr[4:0] == 5'd0))
  else
    $error(
        "csh_dma_rd_chk: buffer AW size %0d burst %0d len %0d",
        m_axi_buf_awsize,
        m_axi_buf_awburst,
        m_axi_buf_awlen
    );

  a_aw_no_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_buf_awvalid |-> ({1'b0, m_axi_buf_awaddr[11:5]} + m_axi_buf_awlen) < 9'd128)
  else
    $error(
        "csh_dma_rd_chk: buffer AW at %h len %0d crosses 4 KiB", m_axi_buf_awaddr, m_axi_buf_awlen
    );

  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_buf_wvalid |-> (m_axi_buf_wstrb != 32'h0))
  else $error("csh_dma_rd_chk: buffer beat with no strobe");

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_buf_bvalid && m_axi_buf_bready |-> bord_out_valid)
  else $error("csh_dma_rd_chk: buffer B with no burst outstanding");

  // W beats of each burst against its AWLEN, in order, whichever comes first
  int aw_len_q[$];
  int w_run_q [$];
  int w_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_len_q.delete();
      w_run_q.delete();
      w_run <= 0;
    end else begin
      if (m_axi_buf_awvalid && m_axi_buf_awready) aw_len_q.push_back(int'(m_axi_buf_awlen) + 1);
      if (m_axi_buf_wvalid && m_axi_buf_wready) begin
        if (m_axi_buf_wlast) begin
          w_run_q.push_back(w_run + 1);
          w_run <= 0;
        end else begin
          w_run <= w_run + 1;
        end
      end
      if (aw_len_q.size() != 0 && w_run_q.size() != 0) begin
        a_w_count :
        assert (aw_len_q[0] == w_run_q[0])
        else
          $error("csh_dma_rd_chk: burst of %0d beats has AWLEN for %0d", w_run_q[0], aw_len_q[0]);
        void'(aw_len_q.pop_front());
        void'(w_run_q.pop_front());
      end
    end
  end

  // ----------------------------------------------------------------------------
  // FIFO pushes are never refused
  // ----------------------------------------------------------------------------
  a_wfifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) wfifo_push |-> wfifo_in_ready)
  else $error("csh_dma_rd_chk: buffer beat pushed into a full W FIFO");

  a_awfifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) awfifo_push |-> awfifo_in_ready)
  else $error("csh_dma_rd_chk: burst pushed into a full AW FIFO");

  a_err_room :
  assert property (@(posedge clk) disable iff (!rst_n) err_push |-> err_in_ready)
  else $error("csh_dma_rd_chk: error event pushed into a full FIFO");

  a_bord_room :
  assert property (@(posedge clk) disable iff (!rst_n) bord_push |-> bord_in_ready)
  else $error("csh_dma_rd_chk: burst order FIFO full at AW");

  // ----------------------------------------------------------------------------
  // Chunk counters never underflow
  // ----------------------------------------------------------------------------
  int shadow_reads[CHUNKS];
  int shadow_beats[CHUNKS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < CHUNKS; i++) begin
        shadow_reads[i] <= 0;
        shadow_beats[i] <= 0;
      end
    end else begin
      for (int i = 0; i < CHUNKS; i++) begin
        int reads;
        int beats;
        reads = shadow_reads[i];
        beats = shadow_beats[i];
        if (tag_grant_valid && int'(tag_grant_entry) == i) reads++;
        if (land_done_valid && int'(land_done_entry) == i) begin
          a_reads_underflow :
          assert (shadow_reads[i] > 0)
          else $error("csh_dma_rd_chk: chunk %0d read count underflow", i);
          reads--;
        end
        if (land_beat_valid && int'(land_beat_entry) == i) beats++;
        if (land_bresp_valid && int'(land_bresp_entry) == i) begin
          a_beats_underflow :
          assert (shadow_beats[i] + ((land_beat_valid && int'(land_beat_entry) == i) ? 1 : 0) >= int'(land_bresp_beats))
          else
            $error(
                "csh_dma_rd_chk: chunk %0d B for %0d beats with %0d written",
                i,
                land_bresp_beats,
                shadow_beats[i]
            );
          beats -= int'(land_bresp_beats);
        end
        shadow_reads[i] <= reads;
        shadow_beats[i] <= beats;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Idle
  // ----------------------------------------------------------------------------
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_rd_idle |-> (tag_busy == '0) && !m_axi_host_arvalid && !m_axi_buf_awvalid &&
                   !m_axi_buf_wvalid && !dma_rd_ret_valid && !dma_rd_err_valid)
  else $error("csh_dma_rd_chk: idle with work outstanding");

  // ----------------------------------------------------------------------------
  // Recorded-error window
  // ----------------------------------------------------------------------------
  // The flag of a context is seen from cycle r + 1. The AR of a list read or
  // data read, first asserted the cycle after its grant, must come before
  // r + ERR_STOP.
  localparam int ERR_STOP = 8;

  logic [3:0]        err_age[NUM_CTX];
  logic              ar_ctx_valid_q;
  logic [CTX_AW-1:0] ar_ctx_q;
  logic              ar_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) err_age[c] <= '0;
      ar_ctx_valid_q <= 1'b0;
      ar_ctx_q       <= '0;
      ar_wait_q      <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        err_age[c] <= !cmd_ctx_err[c] ? 4'd0 : (err_age[c] == 4'hF) ? 4'hF : err_age[c] + 4'd1;
      end
      if (prp_hrd_valid && prp_hrd_ready) begin
        ar_ctx_valid_q <= 1'b1;
        ar_ctx_q       <= prp_ctx;
      end else if (chunk_req_valid && chunk_req_ready) begin
        ar_ctx_valid_q <= 1'b1;
        ar_ctx_q       <= req_ctx;
      end else if (fetch_hrd_valid && fetch_hrd_ready) begin
        ar_ctx_valid_q <= 1'b0;
      end
      ar_wait_q <= m_axi_host_arvalid && !m_axi_host_arready;
    end
  end

  wire ar_first = m_axi_host_arvalid && !ar_wait_q;

  a_ar_in_error_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ar_first && ar_ctx_valid_q && cmd_ctx_err[ar_ctx_q] |-> (int'(err_age[ar_ctx_q]) + 1 < ERR_STOP))
  else $error("csh_dma_rd_chk: AR of context %0d first asserted %0d cycles after its error was recorded",
              ar_ctx_q, int'(err_age[ar_ctx_q]) + 1);

  c_req_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n) chunk_req_valid && !chunk_req_ready ##1 !chunk_req_valid);

  // ----------------------------------------------------------------------------
  // Cover points
  // ----------------------------------------------------------------------------
  c_r_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_host_rvalid && !m_axi_host_rready);

  c_flush_slot :
  cover property (@(posedge clk) disable iff (!rst_n) slot_flush);

  c_residue_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) residue_bypass);

  c_data_tag_limit :
  cover property (@(posedge clk) disable iff (!rst_n) (tag_data_count == 6'(DATA_TAGS)) && chunk_req_valid);

  c_small_read_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
                  (tag_data_count == 6'(DATA_TAGS)) && (fetch_hrd_valid && fetch_hrd_ready));

  c_full_burst :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_buf_awvalid && m_axi_buf_awready && (m_axi_buf_awlen == 8'd15));

  c_chunk_ends_in_dword :
  cover property (@(posedge clk) disable iff (!rst_n)
                  dma_rd_chunk_valid && dma_rd_chunk_ready && !dma_rd_chunk_skip && (dma_rd_chunk_nbytes[1:0] != 2'b00));

  c_skip_chunk :
  cover property (@(posedge clk) disable iff (!rst_n) dma_rd_chunk_valid && dma_rd_chunk_ready && dma_rd_chunk_skip);

  c_host_error :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_host_rvalid && m_axi_host_rready && m_axi_host_rresp[1]);

  c_buf_error :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_buf_bvalid && m_axi_buf_bready && m_axi_buf_bresp[1]);

  c_interleave :
  cover property (@(posedge clk) disable iff (!rst_n)
                  (m_axi_host_rvalid && m_axi_host_rready && !m_axi_host_rlast) ##1
                  (m_axi_host_rvalid && m_axi_host_rready && (m_axi_host_rid != $past(
      m_axi_host_rid
  ))));

endmodule
