// ============================================================================
// csh_prp_map_formal.sv
// PRP walker host range proof wrapper
// ============================================================================

module csh_prp_map_formal (
    clk,
    cmd_disp_valid,
    cmd_disp_ctx,
    cmd_disp_sqid,
    cmd_disp_seq,
    cmd_disp_fw,
    cmd_disp_len,
    cmd_disp_chunks,
    cmd_disp_sqe,
    prp_bedesc_ready,
    prp_mbox_ready,
    cmd_chunk_valid,
    cmd_chunk_ctx,
    cmd_chunk_chunk,
    cmd_chunk_dir,
    cmd_chunk_buf_addr,
    cmd_chunk_nbytes,
    cmd_chunk_total_len,
    cmd_chunk_skip,
    cmd_chunk_fw,
    prp_chunk_ready,
    host_accept,
    host_go,
    host_err
);

  localparam NQ   = 4;
  localparam NCTX = 8;

`include "csh_params.vh"
`include "csh_nvme_defs.vh"
`include "csh_msg.vh"

  input wire clk;
  input wire                       cmd_disp_valid;
  input wire [CSH_CTX_W-1:0]       cmd_disp_ctx;
  input wire [CSH_QID_W-1:0]       cmd_disp_sqid;
  input wire [CSH_SEQ_W-1:0]       cmd_disp_seq;
  input wire                       cmd_disp_fw;
  input wire [CSH_XFER_W-1:0]      cmd_disp_len;
  input wire [CSH_SLOTCNT_W-1:0]   cmd_disp_chunks;
  input wire [CSH_SQE_W-1:0]       cmd_disp_sqe;
  input wire                       prp_bedesc_ready;
  input wire                       prp_mbox_ready;
  input wire                       cmd_chunk_valid;
  input wire [CSH_CTX_W-1:0]       cmd_chunk_ctx;
  input wire [CSH_CHUNK_W-1:0]     cmd_chunk_chunk;
  input wire                       cmd_chunk_dir;
  input wire [CSH_BUF_AW-1:0]      cmd_chunk_buf_addr;
  input wire [CSH_CHUNK_LEN_W-1:0] cmd_chunk_nbytes;
  input wire [CSH_XFER_W-1:0]      cmd_chunk_total_len;
  input wire                       cmd_chunk_skip;
  input wire                       cmd_chunk_fw;
  input wire                       prp_chunk_ready;
  input wire                       host_accept;
  input wire                       host_go;
  input wire                       host_err;

  // ----------------------------------------------------------------------------
  // Reset
  // ----------------------------------------------------------------------------
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  wire rst_n = started_q;

  // ----------------------------------------------------------------------------
  // Unit under proof
  // ----------------------------------------------------------------------------
  wire                       prp_hrd_valid;
  wire [CSH_HADDR_W-1:0]     prp_hrd_addr;
  wire [CSH_RD_BEATS_W-1:0]  prp_hrd_beats;
  wire [CSH_COOKIE_W-1:0]    prp_hrd_cookie;
  wire                       prp_hrd_ready;
  wire                       dma_prp_rsp_valid;
  wire [CSH_COOKIE_W-1:0]    dma_rsp_cookie;
  wire [CSH_BEAT_IDX_W-1:0]  dma_rsp_beat;
  wire [CSH_HDATA_W-1:0]     dma_rsp_data;
  wire                       dma_rsp_err;
  wire                       dma_rsp_last;
  wire                       cmd_disp_ready;
  wire                       prp_bedesc_valid;
  wire [CSH_CTX_W-1:0]       prp_bedesc_ctx;
  wire [CSH_OPC_W-1:0]       prp_bedesc_opcode;
  wire [CSH_NSID_W-1:0]      prp_bedesc_nsid;
  wire [CSH_LBA_W-1:0]       prp_bedesc_slba;
  wire [CSH_NLB_W-1:0]       prp_bedesc_nlb;
  wire                       prp_bedesc_fua;
  wire [CSH_SLOTCNT_W-1:0]   prp_bedesc_chunks;
  wire [CSH_QID_W-1:0]       prp_bedesc_sqid;
  wire [CSH_CID_W-1:0]       prp_bedesc_cid;
  wire [CSH_SEQ_W-1:0]       prp_bedesc_seq;
  wire                       prp_mbox_valid;
  wire [CSH_CTX_W-1:0]       prp_mbox_ctx;
  wire [CSH_QID_W-1:0]       prp_mbox_sqid;
  wire [CSH_SEQ_W-1:0]       prp_mbox_seq;
  wire [CSH_SQE_W-1:0]       prp_mbox_sqe;
  wire                       cmd_chunk_ready;
  wire                       prp_chunk_valid;
  wire [CSH_CTX_W-1:0]       prp_chunk_ctx;
  wire [CSH_CHUNK_W-1:0]     prp_chunk_chunk;
  wire                       prp_chunk_dir;
  wire [CSH_BUF_AW-1:0]      prp_chunk_buf_addr;
  wire [CSH_CHUNK_LEN_W-1:0] prp_chunk_nbytes;
  wire                       prp_chunk_fw;
  wire                       prp_chunk_skip;
  wire [CSH_STATUS_W-1:0]    prp_chunk_status;
  wire [CSH_HADDR_W-1:0]     prp_chunk_seg0_addr;
  wire [CSH_CHUNK_LEN_W-1:0] prp_chunk_seg0_len;
  wire [CSH_HADDR_W-1:0]     prp_chunk_seg1_addr;

  csh_prp #(
      .NUM_QUEUES(NQ),
      .NUM_CTX   (NCTX)
  ) u_prp (
      .clk                (clk),
      .rst_n              (rst_n),
      .prp_hrd_valid      (prp_hrd_valid),
      .prp_hrd_addr       (prp_hrd_addr),
      .prp_hrd_beats      (prp_hrd_beats),
      .prp_hrd_cookie     (prp_hrd_cookie),
      .cmd_disp_ready     (cmd_disp_ready),
      .prp_bedesc_valid   (prp_bedesc_valid),
      .prp_bedesc_ctx     (prp_bedesc_ctx),
      .prp_bedesc_opcode  (prp_bedesc_opcode),
      .prp_bedesc_nsid    (prp_bedesc_nsid),
      .prp_bedesc_slba    (prp_bedesc_slba),
      .prp_bedesc_nlb     (prp_bedesc_nlb),
      .prp_bedesc_fua     (prp_bedesc_fua),
      .prp_bedesc_chunks  (prp_bedesc_chunks),
      .prp_bedesc_sqid    (prp_bedesc_sqid),
      .prp_bedesc_cid     (prp_bedesc_cid),
      .prp_bedesc_seq     (prp_bedesc_seq),
      .prp_mbox_valid     (prp_mbox_valid),
      .prp_mbox_ctx       (prp_mbox_ctx),
      .prp_mbox_sqid      (prp_mbox_sqid),
      .prp_mbox_seq       (prp_mbox_seq),
      .prp_mbox_sqe       (prp_mbox_sqe),
      .cmd_chunk_ready    (cmd_chunk_ready),
      .prp_chunk_valid    (prp_chunk_valid),
      .prp_chunk_ctx      (prp_chunk_ctx),
      .prp_chunk_chunk    (prp_chunk_chunk),
      .prp_chunk_dir      (prp_chunk_dir),
      .prp_chunk_buf_addr (prp_chunk_buf_addr),
      .prp_chunk_nbytes   (prp_chunk_nbytes),
      .prp_chunk_fw       (prp_chunk_fw),
      .prp_chunk_skip     (prp_chunk_skip),
      .prp_chunk_status   (prp_chunk_status),
      .prp_chunk_seg0_addr(prp_chunk_seg0_addr),
      .prp_chunk_seg0_len (prp_chunk_seg0_len),
      .prp_chunk_seg1_addr(prp_chunk_seg1_addr),
      .prp_hrd_ready      (prp_hrd_ready),
      .dma_prp_rsp_valid  (dma_prp_rsp_valid),
      .dma_rsp_cookie     (dma_rsp_cookie),
      .dma_rsp_beat       (dma_rsp_beat),
      .dma_rsp_data       (dma_rsp_data),
      .dma_rsp_err        (dma_rsp_err),
      .dma_rsp_last       (dma_rsp_last),
      .cmd_disp_valid     (cmd_disp_valid),
      .cmd_disp_ctx       (cmd_disp_ctx),
      .cmd_disp_sqid      (cmd_disp_sqid),
      .cmd_disp_seq       (cmd_disp_seq),
      .cmd_disp_fw        (cmd_disp_fw),
      .cmd_disp_len       (cmd_disp_len),
      .cmd_disp_chunks    (cmd_disp_chunks),
      .cmd_disp_sqe       (cmd_disp_sqe),
      .prp_bedesc_ready   (prp_bedesc_ready),
      .prp_mbox_ready     (prp_mbox_ready),
      .cmd_chunk_valid    (cmd_chunk_valid),
      .cmd_chunk_ctx      (cmd_chunk_ctx),
      .cmd_chunk_chunk    (cmd_chunk_chunk),
      .cmd_chunk_dir      (cmd_chunk_dir),
      .cmd_chunk_buf_addr (cmd_chunk_buf_addr),
      .cmd_chunk_nbytes   (cmd_chunk_nbytes),
      .cmd_chunk_total_len(cmd_chunk_total_len),
      .cmd_chunk_skip     (cmd_chunk_skip),
      .cmd_chunk_fw       (cmd_chunk_fw),
      .cmd_ctx_err        ({NCTX{1'b0}}),
      .prp_chunk_ready    (prp_chunk_ready)
  );

  // ----------------------------------------------------------------------------
  // Host memory
  // ----------------------------------------------------------------------------
  // Every qword holds a page address that differs for every qword address and
  // has bits 11:0 clear. The key makes the page values symbolic. It is a
  // flop without reset that keeps its initial value, because read_slang
  // does not turn an anyconst attribute into a constant.
  logic [51:0] mem_key;

  always_ff @(posedge clk) mem_key <= mem_key;

  // Host addresses and list values stay below 16 MiB, which keeps the proof
  // depth affordable. Bits above pass through the walker unchanged.
  always_comb assume (mem_key[51:12] == 40'd0);

  function automatic logic [51:0] mem_page(input logic [63:0] addr);
    mem_page = addr[54:3] ^ mem_key;
  endfunction

  // List reads are served one at a time, beats in order
  logic                      host_busy_q;
  logic [CSH_HADDR_W-1:0]    host_addr_q;
  logic [CSH_RD_BEATS_W-1:0] host_beats_q;
  logic [CSH_COOKIE_W-1:0]   host_cookie_q;
  logic [CSH_BEAT_IDX_W-1:0] host_beat_q;

  assign prp_hrd_ready = !host_busy_q && host_accept;

  wire               host_send = host_busy_q && host_go;
  wire [63:0]        host_line = host_addr_q + {55'd0, host_beat_q, 5'd0};
  wire               host_last = ({1'b0, host_beat_q} + 5'd1 == host_beats_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_busy_q <= 1'b0;
    end else if (prp_hrd_valid && prp_hrd_ready) begin
      host_busy_q <= 1'b1;
    end else if (host_send && host_last) begin
      host_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (prp_hrd_valid && prp_hrd_ready) begin
      host_addr_q   <= prp_hrd_addr;
      host_beats_q  <= prp_hrd_beats;
      host_cookie_q <= prp_hrd_cookie;
      host_beat_q   <= '0;
    end else if (host_send) begin
      host_beat_q <= host_beat_q + 1'b1;
    end
  end

  assign dma_prp_rsp_valid = host_send;
  assign dma_rsp_cookie    = host_cookie_q;
  assign dma_rsp_beat      = host_beat_q;
  assign dma_rsp_err       = host_err;
  assign dma_rsp_last      = host_last;

  genvar lane;
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_lane
      assign dma_rsp_data[lane*64+:64] = {mem_page(host_line + 64'(lane * 8)), 12'h000};
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Handshakes from the command unit
  // ----------------------------------------------------------------------------
  logic                     disp_wait_q;
  logic [CSH_CTX_W-1:0]     disp_ctx_q;
  logic                     disp_fw_q;
  logic [CSH_XFER_W-1:0]    disp_len_q;
  logic [CSH_SQE_W-1:0]     disp_sqe_q;
  logic                     chunk_wait_q;
  logic [CSH_CTX_W-1:0]     chunk_ctx_q;
  logic [CSH_CHUNK_W-1:0]   chunk_index_q;
  logic [CSH_CHUNK_LEN_W-1:0] chunk_nbytes_q;
  logic [CSH_XFER_W-1:0]    chunk_total_q;
  logic                     chunk_skip_q;
  logic                     chunk_fw_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_wait_q  <= 1'b0;
      chunk_wait_q <= 1'b0;
    end else begin
      disp_wait_q  <= cmd_disp_valid && !cmd_disp_ready;
      chunk_wait_q <= cmd_chunk_valid && !cmd_chunk_ready;
    end
  end

  always_ff @(posedge clk) begin
    disp_ctx_q     <= cmd_disp_ctx;
    disp_fw_q      <= cmd_disp_fw;
    disp_len_q     <= cmd_disp_len;
    disp_sqe_q     <= cmd_disp_sqe;
    chunk_ctx_q    <= cmd_chunk_ctx;
    chunk_index_q  <= cmd_chunk_chunk;
    chunk_nbytes_q <= cmd_chunk_nbytes;
    chunk_total_q  <= cmd_chunk_total_len;
    chunk_skip_q   <= cmd_chunk_skip;
    chunk_fw_q     <= cmd_chunk_fw;
  end

  always_comb begin
    assume (cmd_disp_ctx < NCTX);
    assume (cmd_chunk_ctx < NCTX);
    if (!rst_n) begin
      assume (!cmd_disp_valid);
      assume (!cmd_chunk_valid);
    end
    if (disp_wait_q) begin
      assume (cmd_disp_valid);
      assume (cmd_disp_ctx == disp_ctx_q);
      assume (cmd_disp_fw == disp_fw_q);
      assume (cmd_disp_len == disp_len_q);
      assume (cmd_disp_sqe == disp_sqe_q);
    end
    if (chunk_wait_q) begin
      assume (cmd_chunk_valid);
      assume (cmd_chunk_ctx == chunk_ctx_q);
      assume (cmd_chunk_chunk == chunk_index_q);
      assume (cmd_chunk_nbytes == chunk_nbytes_q);
      assume (cmd_chunk_total_len == chunk_total_q);
      assume (cmd_chunk_skip == chunk_skip_q);
      assume (cmd_chunk_fw == chunk_fw_q);
    end
    if (cmd_chunk_valid) begin
      assume (cmd_chunk_nbytes <= 13'd4096);
      assume (cmd_chunk_total_len <= 19'd262144);
    end
  end

  // ----------------------------------------------------------------------------
  // Watched context
  // ----------------------------------------------------------------------------
  // One context is followed from its dispatch. Its chunks come only after
  // the dispatch and never while a new dispatch of it waits, with the
  // lengths asserted by the command unit proof. The context is dispatched
  // again only once all of its chunks are back. Other contexts send nothing,
  // which keeps the depth of a chained list within reach.
  logic [CSH_CTX_W-1:0] watch_ctx;

  always_ff @(posedge clk) watch_ctx <= watch_ctx;

  logic                  watch_seen_q;
  logic [63:0]           watch_prp1_q;
  logic [63:0]           watch_prp2_q;
  logic [CSH_XFER_W-1:0] watch_len_q;
  logic [2:0]            watch_open_q;

  wire watch_disp     = cmd_disp_valid && cmd_disp_ready && (cmd_disp_ctx == watch_ctx);
  wire watch_chunk_in = cmd_chunk_valid && cmd_chunk_ready && (cmd_chunk_ctx == watch_ctx);
  wire watch_chunk_out = prp_chunk_valid && prp_chunk_ready && (prp_chunk_ctx == watch_ctx);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_seen_q <= 1'b0;
      watch_open_q <= 3'd0;
    end else begin
      if (watch_disp) begin
        watch_seen_q <= !cmd_disp_fw;
      end
      watch_open_q <= watch_open_q + {2'b00, watch_chunk_in} - {2'b00, watch_chunk_out};
    end
  end

  always_ff @(posedge clk) begin
    if (watch_disp) begin
      watch_prp1_q <= cmd_disp_sqe[CSH_SQE_PRP1_LSB+:64];
      watch_prp2_q <= cmd_disp_sqe[CSH_SQE_PRP2_LSB+:64];
      watch_len_q  <= cmd_disp_len;
    end
  end

  wire [CSH_XFER_W-1:0] in_start = CSH_XFER_W'({cmd_chunk_chunk, 12'h000});
  wire [CSH_XFER_W-1:0] in_rest  = cmd_chunk_total_len - in_start;

  always_comb begin
    assume (watch_ctx < NCTX);
    assume (!cmd_disp_valid || (cmd_disp_ctx == watch_ctx));
    assume (!cmd_chunk_valid || (cmd_chunk_ctx == watch_ctx));
    assume (u_prp.u_ptr_ram.watch_addr == watch_ctx[2:0]);
    assume (u_prp.u_next_ram.watch_addr == watch_ctx[2:0]);
    assume (u_prp.u_bank0_ram.watch_addr == watch_ctx[2:0]);
    assume (u_prp.u_bank1_ram.watch_addr == watch_ctx[2:0]);
    assume (watch_open_q != 3'd7);
    if (cmd_disp_valid && (cmd_disp_ctx == watch_ctx)) begin
      assume (watch_open_q == 3'd0);
      assume (cmd_disp_sqe[CSH_SQE_PRP1_LSB+24+:40] == 40'd0);
      assume (cmd_disp_sqe[CSH_SQE_PRP2_LSB+24+:40] == 40'd0);
      assume (cmd_disp_len != 19'd0);
      assume (cmd_disp_len <= 19'd262144);
    end
    if (cmd_chunk_valid && (cmd_chunk_ctx == watch_ctx)) begin
      assume (watch_seen_q);
      assume (!(cmd_disp_valid && (cmd_disp_ctx == watch_ctx)));
      assume (!cmd_chunk_fw);
      assume (cmd_chunk_total_len == watch_len_q);
      assume (in_start < cmd_chunk_total_len);
      assume (cmd_chunk_nbytes == ((in_rest >= 19'd4096) ? 13'd4096 : in_rest[12:0]));
    end
  end

  // ----------------------------------------------------------------------------
  // Reference host pages
  // ----------------------------------------------------------------------------
  // Host page p of the transfer, from PRP1, PRP2 or the list. A first list
  // page that cannot hold every entry keeps the next list page address in
  // its last entry.
  wire [11:0] ref_ofs    = watch_prp1_q[11:0];
  wire [19:0] ref_span   = {8'd0, ref_ofs} + {1'b0, watch_len_q} + 20'd4095;
  wire [7:0]  ref_npages = ref_span[19:12];
  wire [8:0]  ref_pos0   = watch_prp2_q[11:3];
  wire [9:0]  ref_room   = 10'd512 - {1'b0, ref_pos0};
  wire        ref_chain  = ({2'b00, ref_npages} - 10'd1) > ref_room;
  wire [51:0] ref_next   = mem_page({watch_prp2_q[63:12], 12'hff8});

  function automatic logic [51:0] ref_page(input logic [6:0] p);
    logic [9:0] index;
    logic [9:0] first;
    index = {3'b000, p} - 10'd1;
    first = {1'b0, ref_pos0} + index;
    if (p == 7'd0) begin
      ref_page = watch_prp1_q[63:12];
    end else if (ref_npages == 8'd2) begin
      ref_page = watch_prp2_q[63:12];
    end else if (!ref_chain || (first < 10'd511)) begin
      ref_page = mem_page({watch_prp2_q[63:12], first[8:0], 3'b000});
    end else begin
      ref_page = mem_page({ref_next, first[8:0] + 9'd1, 3'b000});
    end
  endfunction

  wire        out_watch  = rst_n && prp_chunk_valid && (prp_chunk_ctx == watch_ctx) && watch_seen_q;
  wire        out_data   = out_watch && !prp_chunk_skip;
  wire [6:0]  out_page   = {1'b0, prp_chunk_chunk};
  wire [12:0] ref_first  = 13'd4096 - {1'b0, ref_ofs};
  wire        ref_seg1   = (prp_chunk_nbytes > ref_first);
  wire        ref_list   = (ref_npages > 8'd2);
  wire        ref_uses   = (prp_chunk_chunk != 6'd0) || ref_seg1;
  wire        ref_direct = (ref_npages == 8'd2) && ref_uses;

  // ----------------------------------------------------------------------------
  // Host ranges of a chunk
  // ----------------------------------------------------------------------------
  a_map_seg0_addr :
  assert property (@(posedge clk) !out_data ||
      (prp_chunk_seg0_addr == {ref_page(out_page), ref_ofs}));

  a_map_seg0_len :
  assert property (@(posedge clk) !out_data ||
      (prp_chunk_seg0_len == (ref_seg1 ? ref_first : prp_chunk_nbytes)));

  a_map_seg1_addr :
  assert property (@(posedge clk) !out_data || !ref_seg1 ||
      (prp_chunk_seg1_addr == {ref_page(out_page + 7'd1), 12'h000}));

  // A PRP2 with a bad offset never reaches a host access of a chunk that uses it
  a_map_prp2_offset :
  assert property (@(posedge clk) !out_data ||
      !((ref_direct && (watch_prp2_q[11:0] != 12'h000)) ||
        (ref_list && ref_uses && (watch_prp2_q[2:0] != 3'b000))));

  // ----------------------------------------------------------------------------
  // Reachability
  // ----------------------------------------------------------------------------
`ifndef CSH_MAP_CHAIN
  c_map_direct :
  cover property (@(posedge clk) out_data && ref_seg1 && (ref_npages == 8'd2));
`endif

  c_map_list :
  cover property (@(posedge clk) out_data && ref_list && (prp_chunk_chunk != 6'd0));

  // A chained list needs three lookups and two list reads, which is deeper
  // than the bounded proof, so this cover has a task of its own. The task
  // keeps every ready and the host high and fixes the host memory, context 0
  // is dispatched once with PRP2 two entries before the end of its page, and
  // chunk 2 of the four-page transfer follows at once, so its page comes from
  // the chained list page. These rules only narrow the proof environment.
`ifdef CSH_MAP_CHAIN
  logic chain_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_sent_q <= 1'b0;
    end else if (watch_chunk_in) begin
      chain_sent_q <= 1'b1;
    end
  end

  always_comb begin
    assume (watch_ctx == '0);
    assume (mem_key == '0);
    assume (prp_bedesc_ready && prp_mbox_ready && prp_chunk_ready);
    assume (host_accept && host_go && !host_err);
    assume (cmd_disp_valid == (rst_n && !watch_seen_q));
    assume (cmd_chunk_valid == (watch_seen_q && !chain_sent_q));
    if (cmd_disp_valid) begin
      assume (!cmd_disp_fw);
      assume (cmd_disp_len == 19'd16384);
      assume (cmd_disp_sqe == {CSH_SQE_W{1'b0}} |
              ({{(CSH_SQE_W - 64) {1'b0}}, 64'h0000_1000} << CSH_SQE_PRP1_LSB) |
              ({{(CSH_SQE_W - 64) {1'b0}}, 64'h0000_2ff0} << CSH_SQE_PRP2_LSB));
    end
    if (cmd_chunk_valid) begin
      assume (cmd_chunk_chunk == 6'd2);
      assume (!cmd_chunk_skip);
    end
  end

  c_map_chain :
  cover property (@(posedge clk) out_data && ref_list && ref_chain &&
      ({1'b0, ref_pos0} + {4'd0, prp_chunk_chunk} > 10'd511));
`endif

endmodule
