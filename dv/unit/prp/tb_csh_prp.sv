// ============================================================================
// tb_csh_prp.sv
// PRP walker unit testbench
// ============================================================================

module tb_csh_prp;

  localparam int NUM_CTX    = 256;
  localparam int PAGE_BYTES = 4096;

  localparam logic [14:0] STS_OK     = 15'h0000;
  localparam logic [14:0] STS_XFER   = 15'h0004;
  localparam logic [14:0] STS_OFFSET = 15'h4013;

  // Model outcomes of a page lookup
  localparam int LOOK_OK     = 0;
  localparam int LOOK_HOST   = 1;
  localparam int LOOK_OFFSET = 2;

  // Injected error kinds
  localparam int ERR_NONE       = 0;
  localparam int ERR_HOST_FIRST = 1;
  localparam int ERR_HOST_LAST  = 2;
  localparam int ERR_ENTRY      = 3;
  localparam int ERR_CHAIN      = 4;
  localparam int ERR_DIRECT     = 5;
  localparam int ERR_LIST_ALIGN = 6;

  // ----------------------------------------------------------------------------
  // Clock, reset and DUT
  // ----------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  logic         prp_hrd_valid;
  logic [63:0]  prp_hrd_addr;
  logic [4:0]   prp_hrd_beats;
  logic [9:0]   prp_hrd_cookie;
  logic         prp_hrd_ready;
  logic         cmd_disp_ready;
  logic         prp_bedesc_valid;
  logic [7:0]   prp_bedesc_ctx;
  logic [7:0]   prp_bedesc_opcode;
  logic [31:0]  prp_bedesc_nsid;
  logic [63:0]  prp_bedesc_slba;
  logic [15:0]  prp_bedesc_nlb;
  logic         prp_bedesc_fua;
  logic [6:0]   prp_bedesc_chunks;
  logic [5:0]   prp_bedesc_sqid;
  logic [15:0]  prp_bedesc_cid;
  logic [15:0]  prp_bedesc_seq;
  logic         prp_mbox_valid;
  logic [7:0]   prp_mbox_ctx;
  logic [5:0]   prp_mbox_sqid;
  logic [15:0]  prp_mbox_seq;
  logic [511:0] prp_mbox_sqe;
  logic         cmd_chunk_ready;
  logic         prp_chunk_valid;
  logic [7:0]   prp_chunk_ctx;
  logic [5:0]   prp_chunk_chunk;
  logic         prp_chunk_dir;
  logic [31:0]  prp_chunk_buf_addr;
  logic [12:0]  prp_chunk_nbytes;
  logic         prp_chunk_fw;
  logic         prp_chunk_skip;
  logic [14:0]  prp_chunk_status;
  logic [63:0]  prp_chunk_seg0_addr;
  logic [12:0]  prp_chunk_seg0_len;
  logic [63:0]  prp_chunk_seg1_addr;
  logic         dma_prp_rsp_valid;
  logic [9:0]   dma_rsp_cookie;
  logic [3:0]   dma_rsp_beat;
  logic [255:0] dma_rsp_data;
  logic         dma_rsp_err;
  logic         dma_rsp_last;
  logic         cmd_disp_valid;
  logic [7:0]   cmd_disp_ctx;
  logic [5:0]   cmd_disp_sqid;
  logic [15:0]  cmd_disp_seq;
  logic         cmd_disp_fw;
  logic [18:0]  cmd_disp_len;
  logic [6:0]   cmd_disp_chunks;
  logic [511:0] cmd_disp_sqe;
  logic         prp_bedesc_ready;
  logic         prp_mbox_ready;
  logic         cmd_chunk_valid;
  logic [7:0]   cmd_chunk_ctx;
  logic [5:0]   cmd_chunk_chunk;
  logic         cmd_chunk_dir;
  logic [31:0]  cmd_chunk_buf_addr;
  logic [12:0]  cmd_chunk_nbytes;
  logic [18:0]  cmd_chunk_total_len;
  logic         cmd_chunk_skip;
  logic         cmd_chunk_fw;
  logic         prp_chunk_ready;
  logic [NUM_CTX-1:0] cmd_ctx_err;

  csh_prp #(
      .NUM_QUEUES(33),
      .NUM_CTX   (NUM_CTX)
  ) dut (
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
      .cmd_ctx_err        (cmd_ctx_err),
      .prp_chunk_ready    (prp_chunk_ready)
  );

  // ----------------------------------------------------------------------------
  // Test settings
  // ----------------------------------------------------------------------------
  string test_name;
  int    seed;

  int num_cmds;
  int ctx_pool;
  int max_inflight;
  int max_blocks;
  int page_pool;
  int pct_fw;
  int pct_skip;
  int pct_chain;
  int pct_list_ofs;
  int pct_prp1_ofs;
  int pct_err_host;
  int pct_err_offset;
  int lat_min;
  int lat_max;
  int pct_hrd_ready;
  int pct_chunk_ready;
  int pct_desc_ready;
  int pct_rsp_idle;
  int pct_chunk_gap;
  int num_resets;
  bit perf_mode;
  bit perf_prp1_ofs;
  bit expect_no_reads;
  bit in_order;
  bit chunks_after_dispatch;
  bit err_once;
  bit perf_shuffle;
  bit desc_hold;
  int pct_flag;

  task automatic configure();
    num_cmds        = 400;
    ctx_pool        = 256;
    max_inflight    = 16;
    max_blocks      = 512;
    page_pool       = 4096;
    pct_fw          = 20;
    pct_skip        = 5;
    pct_chain       = 15;
    pct_list_ofs    = 50;
    pct_prp1_ofs    = 50;
    pct_err_host    = 0;
    pct_err_offset  = 0;
    lat_min         = 1;
    lat_max         = 400;
    pct_hrd_ready   = 70;
    pct_chunk_ready = 70;
    pct_desc_ready  = 60;
    pct_rsp_idle    = 30;
    pct_chunk_gap   = 30;
    num_resets      = 0;
    perf_mode       = 1'b0;
    perf_prp1_ofs   = 1'b0;
    expect_no_reads = 1'b0;
    in_order        = 1'b0;
    chunks_after_dispatch = 1'b0;
    err_once        = 1'b0;
    perf_shuffle    = 1'b0;
    desc_hold       = 1'b0;
    pct_flag        = 0;

    case (test_name)
      "prp_random": begin
        pct_err_host   = 4;
        pct_err_offset = 4;
      end
      "prp_chain": begin
        num_cmds   = 250;
        pct_chain  = 100;
        pct_skip   = 0;
        max_blocks = 512;
      end
      "prp_errors": begin
        num_cmds       = 300;
        pct_chain      = 40;
        pct_err_host   = 30;
        pct_err_offset = 30;
      end
      "prp_reuse": begin
        num_cmds        = 400;
        ctx_pool        = 3;
        max_inflight    = 3;
        page_pool       = 24;
        max_blocks      = 160;
        lat_min         = 1;
        lat_max         = 24;
        pct_chunk_gap   = 0;
        pct_desc_ready  = 100;
        pct_chunk_ready = 90;
        pct_err_host    = 5;
        pct_err_offset  = 5;
      end
      "prp_skip": begin
        num_cmds        = 60;
        pct_skip        = 100;
        expect_no_reads = 1'b1;
      end
      "prp_reset": begin
        num_cmds   = 300;
        num_resets = 3;
      end
      "prp_perf", "prp_perf_offset", "prp_perf_shuffle": begin
        num_cmds        = 64;
        max_inflight    = 8;
        pct_fw          = 0;
        pct_skip        = 0;
        pct_chain       = 0;
        pct_list_ofs    = 0;
        lat_min         = 320;
        lat_max         = 320;
        pct_hrd_ready   = 100;
        pct_chunk_ready = 100;
        pct_desc_ready  = 100;
        pct_rsp_idle    = 0;
        pct_chunk_gap   = 0;
        perf_mode       = 1'b1;
        perf_prp1_ofs   = (test_name == "prp_perf_offset");
        perf_shuffle    = (test_name == "prp_perf_shuffle");
      end
      // Short direct commands, all dispatched before any chunk, every ready high
      "prp_stream": begin
        num_cmds              = 96;
        max_inflight          = 96;
        max_blocks            = 16;
        pct_fw                = 0;
        pct_skip              = 0;
        pct_prp1_ofs          = 0;
        pct_hrd_ready         = 100;
        pct_chunk_ready       = 100;
        pct_desc_ready        = 100;
        pct_chunk_gap         = 0;
        chunks_after_dispatch = 1'b1;
      end
      // Chunks of one listed command in order, close behind each other
      "prp_fill_behind": begin
        num_cmds        = 150;
        max_inflight    = 2;
        max_blocks      = 256;
        pct_skip        = 0;
        pct_fw          = 0;
        pct_chain       = 30;
        lat_min         = 4;
        lat_max         = 40;
        pct_hrd_ready   = 100;
        pct_chunk_ready = 100;
        pct_desc_ready  = 100;
        pct_rsp_idle    = 0;
        pct_chunk_gap   = 0;
        in_order        = 1'b1;
      end
      // Many short commands, so dispatches meet chunks inside the pipeline
      "prp_disp_behind": begin
        num_cmds        = 400;
        max_inflight    = 24;
        max_blocks      = 24;
        pct_desc_ready  = 100;
        pct_chunk_ready = 100;
        pct_hrd_ready   = 100;
        pct_chunk_gap   = 0;
        lat_min         = 2;
        lat_max         = 30;
      end
      // A slow chunk output behind a full pending table
      "prp_out_stall": begin
        num_cmds        = 200;
        max_inflight    = 16;
        max_blocks      = 64;
        pct_chunk_ready = 8;
        pct_chunk_gap   = 0;
        lat_min         = 2;
        lat_max         = 60;
      end
      // One 64 KiB list command per error beat, with the first read of one
      // line failing and every later read of it good
      "prp_list_err_once": begin
        num_cmds        = 2;
        max_inflight    = 1;
        pct_fw          = 0;
        pct_skip        = 0;
        lat_min         = 50;
        lat_max         = 50;
        pct_hrd_ready   = 100;
        pct_chunk_ready = 100;
        pct_desc_ready  = 100;
        pct_rsp_idle    = 0;
        pct_chunk_gap   = 0;
        in_order        = 1'b1;
        err_once        = 1'b1;
      end
      // Chunks of many short list commands with list beats landing at once
      "prp_land_race": begin
        num_cmds        = 600;
        max_inflight    = 24;
        max_blocks      = 40;
        pct_fw          = 0;
        pct_skip        = 0;
        pct_prp1_ofs    = 0;
        lat_min         = 1;
        lat_max         = 6;
        pct_hrd_ready   = 100;
        pct_chunk_ready = 100;
        pct_desc_ready  = 100;
        pct_rsp_idle    = 0;
        pct_chunk_gap   = 0;
      end
      // Descriptor and mailbox ready low for long stretches
      "prp_desc_hold": begin
        num_cmds        = 200;
        max_inflight    = 12;
        max_blocks      = 64;
        desc_hold       = 1'b1;
      end
      // Commands whose context gets an error recorded while chunks wait on
      // list reads, some of them still in the request register
      "prp_drop_wait": begin
        num_cmds        = 160;
        max_inflight    = 10;
        max_blocks      = 256;
        pct_skip        = 0;
        pct_chain       = 20;
        lat_min         = 150;
        lat_max         = 330;
        pct_hrd_ready   = 40;
        pct_flag        = 50;
      end
      default: begin
        $display("FAIL %s: unknown test", test_name);
        $finish;
      end
    endcase
  endtask

  function automatic bit chance(int percent);
    return ($urandom_range(99, 0) < percent);
  endfunction

  // ----------------------------------------------------------------------------
  // Host memory
  // ----------------------------------------------------------------------------
  longint unsigned mem[longint unsigned];
  bit              page_err[longint unsigned];
  bit              line_err_once[longint unsigned];
  int              page_owner[longint unsigned];
  longint unsigned pool_page[];
  bit              pool_used[];

  function automatic longint unsigned noise(longint unsigned addr);
    longint unsigned value;
    value = addr * 64'h9E37_79B9_7F4A_7C15;
    return value ^ (value >> 29);
  endfunction

  function automatic longint unsigned read_qword(longint unsigned addr);
    if (mem.exists(addr >> 3)) return mem[addr>>3];
    return noise(addr);
  endfunction

  function automatic longint unsigned random_page();
    longint unsigned page;
    page = {$urandom, $urandom};
    return page & 64'h000F_FFFF_FFFF_FFFF;
  endfunction

  // ----------------------------------------------------------------------------
  // Commands
  // ----------------------------------------------------------------------------
  class cmd_t;
    int              id;
    int              ctx;
    bit              fw;
    bit              dir;
    int              len;
    int              nchunks;
    int              npages;
    longint unsigned prp1;
    longint unsigned prp2;
    int              list_idx[$];
    int              chunks_left;
    int              next_chunk;
    int              err_kind;
    int              err_line;
    int              order[$];
    bit              skip_all;
    bit              will_flag;
    longint          flag_at;
    logic [511:0]    sqe;
    logic [15:0]     seq;
    logic [5:0]      sqid;
  endclass

  typedef struct {
    int              cmd_id;
    bit              skip;
    logic [14:0]     status;
    longint unsigned seg0;
    int              len0;
    longint unsigned seg1;
    bit              dir;
    logic [31:0]     buf_addr;
    int              nbytes;
    bit              fw;
  } expect_t;

  cmd_t    cmds[int];
  expect_t expect_map[int];
  int      free_ctx[$];
  int      next_id;
  int      started;
  int      completed;
  int      inflight;
  int      active_ids[$];
  int      avail_cmd[$];
  int      avail_chunk[$];
  int      errors;

  function automatic int alloc_list_page();
    int tries;
    int idx;
    for (tries = 0; tries < 100000; tries++) begin
      idx = $urandom_range(page_pool - 1, 0);
      if (!pool_used[idx]) begin
        pool_used[idx] = 1'b1;
        for (int q = 0; q < 512; q++) begin
          mem[(pool_page[idx] << 9) | longint'(q)] = {$urandom, $urandom};
        end
        return idx;
      end
    end
    return -1;
  endfunction

  // Lays the list out the way the host does: the last position of a page holds
  // the pointer to the next page whenever more than one entry is left.
  function automatic void build_list(cmd_t c, int first_pos, longint unsigned data_page[]);
    int              entries;
    int              pos;
    int              idx;
    longint unsigned page;
    entries = c.npages - 1;
    idx     = alloc_list_page();
    c.list_idx.push_back(idx);
    page   = pool_page[idx];
    c.prp2 = (page << 12) | longint'(first_pos * 8);
    pos    = first_pos;
    for (int e = 0; e < entries; e++) begin
      if ((pos == 511) && (entries - e > 1)) begin
        idx = alloc_list_page();
        c.list_idx.push_back(idx);
        mem[(page << 9) | 511] = pool_page[idx] << 12;
        page = pool_page[idx];
        pos  = 0;
      end
      mem[(page<<9)|longint'(pos)] = data_page[e+1] << 12;
      pos++;
    end
  endfunction

  function automatic cmd_t new_cmd(int ctx);
    cmd_t            c;
    int              ofs;
    int              entries;
    int              first_pos;
    longint unsigned data_page[];
    longint unsigned qaddr;
    int              pick;

    c          = new;
    c.id       = next_id;
    next_id++;
    c.ctx      = ctx;
    c.fw       = chance(pct_fw);
    c.dir      = 1'($urandom_range(1, 0));
    c.skip_all = chance(pct_skip);
    c.err_kind = ERR_NONE;
    c.will_flag = chance(pct_flag);
    c.flag_at   = -1;

    if (perf_mode) begin
      c.len = 131072;
      ofs   = perf_prp1_ofs ? 512 : 0;
    end else if (err_once) begin
      c.len = 65536;
      ofs   = 0;
    end else begin
      c.len = 512 * $urandom_range(max_blocks, 1);
      ofs   = chance(pct_prp1_ofs) ? 4 * $urandom_range(1023, 1) : 0;
    end
    if ((pct_chain == 100) && (c.len < 3 * PAGE_BYTES)) c.len = 3 * PAGE_BYTES + 512 * $urandom_range(400, 0);

    c.nchunks     = (c.len + PAGE_BYTES - 1) / PAGE_BYTES;
    c.npages      = (ofs + c.len + PAGE_BYTES - 1) / PAGE_BYTES;
    c.chunks_left = c.nchunks;
    c.next_chunk  = 0;

    data_page = new[c.npages];
    foreach (data_page[p]) data_page[p] = random_page();
    c.prp1 = (data_page[0] << 12) | longint'(ofs);

    entries = c.npages - 1;
    if (c.npages == 1) begin
      c.prp2 = {$urandom, $urandom};
    end else if (c.npages == 2) begin
      c.prp2 = data_page[1] << 12;
    end else begin
      if (err_once) begin
        first_pos = 0;
      end else if (chance(pct_chain) && (entries >= 2)) begin
        first_pos = $urandom_range(511, 513 - entries);
      end else if (chance(pct_list_ofs)) begin
        first_pos = $urandom_range(512 - entries, 0);
      end else begin
        first_pos = 0;
      end
      build_list(c, first_pos, data_page);
    end

    // Error injection
    if (chance(pct_err_host) && (c.npages > 2)) begin
      if (chance(50)) begin
        c.err_kind = ERR_HOST_FIRST;
        page_err[pool_page[c.list_idx[0]]] = 1'b1;
      end else begin
        c.err_kind = ERR_HOST_LAST;
        page_err[pool_page[c.list_idx[c.list_idx.size()-1]]] = 1'b1;
      end
    end else if (chance(pct_err_offset)) begin
      if (c.npages == 2) begin
        c.err_kind = ERR_DIRECT;
        c.prp2     = c.prp2 | longint'(8 * $urandom_range(511, 1));
      end else if (c.npages > 2) begin
        pick = $urandom_range(9, 0);
        if ((pick == 0) && (c.list_idx.size() > 1)) begin
          c.err_kind = ERR_CHAIN;
          qaddr      = (pool_page[c.list_idx[0]] << 12) | 64'hFF8;
          mem[qaddr>>3] = mem[qaddr>>3] | longint'($urandom_range(4095, 1));
        end else if (pick == 1) begin
          c.err_kind = ERR_LIST_ALIGN;
          c.prp2     = c.prp2 | longint'($urandom_range(7, 1));
        end else begin
          c.err_kind = ERR_ENTRY;
          void'(entry_addr(c, $urandom_range(entries - 1, 0), qaddr));
          mem[qaddr>>3] = mem[qaddr>>3] | longint'($urandom_range(4095, 1));
        end
      end
    end

    foreach (c.list_idx[k]) page_owner[pool_page[c.list_idx[k]]] = c.id;

    // Chunks 1 and 2 need line 0 and chunks 5 and 6 line 1, so all four sit
    // in the table when the read of lines 0 and 1 lands, one beat failing
    c.err_line = -1;
    if (err_once) begin
      c.err_line = c.id % 2;
      c.skip_all = 1'b0;
      line_err_once[(c.prp2 & ~64'hFFF) + longint'(32 * c.err_line)] = 1'b1;
      c.order = '{1, 2, 5, 6, 3, 4, 7, 8, 9, 10, 11, 12, 13, 14, 15, 0};
    end else begin
      for (int k = 0; k < c.nchunks; k++) c.order.push_back(k);
      if (perf_shuffle) c.order.shuffle();
    end

    c.seq  = 16'($urandom);
    c.sqid = 6'($urandom_range(32, 0));
    c.sqe  = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
              $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    c.sqe[255:192] = c.prp1;
    c.sqe[319:256] = c.prp2;
    return c;
  endfunction

  // ----------------------------------------------------------------------------
  // Reference walk
  // ----------------------------------------------------------------------------
  // Host address of list entry e, following chain pointers by the rule that
  // a page's last position is a pointer when more than one entry is left
  function automatic int entry_addr(cmd_t c, int e, output longint unsigned qaddr);
    longint unsigned cur;
    longint unsigned value;
    int              remaining;
    int              base;
    int              slots;
    int              here;
    cur       = c.prp2;
    remaining = c.npages - 1;
    base      = 0;
    qaddr     = 0;
    forever begin
      slots = (PAGE_BYTES - int'(cur[11:0])) / 8;
      here  = (remaining > slots) ? slots - 1 : remaining;
      if (e - base < here) begin
        qaddr = cur + longint'(8 * int'(e - base));
        return LOOK_OK;
      end
      qaddr = cur + longint'(8 * here);
      if (page_err.exists(qaddr >> 12)) return LOOK_HOST;
      value = read_qword(qaddr);
      if (value[11:0] != 12'h000) return LOOK_OFFSET;
      base      = base + here;
      remaining = remaining - here;
      cur       = value;
    end
  endfunction

  function automatic int page_addr(cmd_t c, int p, output longint unsigned addr);
    longint unsigned qaddr;
    longint unsigned value;
    int              result;
    addr = 0;
    if (p == 0) begin
      addr = {c.prp1[63:12], 12'h000};
      return LOOK_OK;
    end
    if (c.npages == 2) begin
      if (c.prp2[11:0] != 12'h000) return LOOK_OFFSET;
      addr = c.prp2;
      return LOOK_OK;
    end
    if (c.prp2[2:0] != 3'b000) return LOOK_OFFSET;
    result = entry_addr(c, p - 1, qaddr);
    if (result != LOOK_OK) return result;
    if (page_err.exists(qaddr >> 12)) return LOOK_HOST;
    value = read_qword(qaddr);
    if (value[11:0] != 12'h000) return LOOK_OFFSET;
    addr = value;
    return LOOK_OK;
  endfunction

  function automatic expect_t model_chunk(cmd_t c, int k, int nbytes, bit skip, logic [31:0] buf_addr);
    expect_t         x;
    int              ofs;
    int              first;
    int              page;
    int              in_page;
    int              room;
    int              r0;
    int              r1;
    longint unsigned a0;
    longint unsigned a1;
    ofs        = int'(c.prp1[11:0]);
    first      = PAGE_BYTES - ofs;
    x.cmd_id   = c.id;
    x.dir      = c.dir;
    x.buf_addr = buf_addr;
    x.nbytes   = nbytes;
    x.fw       = c.fw;
    x.seg0     = 0;
    x.seg1     = 0;
    x.len0     = nbytes;
    if (k == 0) begin
      page   = 0;
      in_page = ofs;
    end else begin
      page   = 1 + (k * PAGE_BYTES - first) / PAGE_BYTES;
      in_page = (k * PAGE_BYTES - first) % PAGE_BYTES;
    end
    room = PAGE_BYTES - in_page;
    x.len0 = (nbytes < room) ? nbytes : room;
    r0 = page_addr(c, page, a0);
    r1 = LOOK_OK;
    a1 = 0;
    if (x.len0 < nbytes) r1 = page_addr(c, page + 1, a1);

    // Chunks whose two entries sit on different list pages
    if ((x.len0 < nbytes) && (page >= 1) && (c.npages > 2) && !skip) begin
      longint unsigned q0;
      longint unsigned q1;
      if ((entry_addr(c, page - 1, q0) == LOOK_OK) && (entry_addr(c, page, q1) == LOOK_OK) &&
          ((q0 >> 12) != (q1 >> 12))) begin
        cross_count++;
      end
    end
    x.seg0 = {a0[63:12], 12'(in_page)};
    x.seg1 = a1;
    if (skip) begin
      x.skip   = 1'b1;
      x.status = STS_OK;
    end else if ((r0 == LOOK_HOST) || (r1 == LOOK_HOST)) begin
      x.skip   = 1'b1;
      x.status = STS_XFER;
    end else if ((r0 == LOOK_OFFSET) || (r1 == LOOK_OFFSET)) begin
      x.skip   = 1'b1;
      x.status = STS_OFFSET;
    end else begin
      x.skip   = 1'b0;
      x.status = STS_OK;
    end

    // The chunk that issued the failed read, and every chunk needing an entry
    // of the failed line, fail without a further read of it
    if ((c.err_line >= 0) && !skip && ((k == 1) || ((k >= 2) && ((k - 1) / 4 == c.err_line)))) begin
      x.skip   = 1'b1;
      x.status = STS_XFER;
    end
    return x;
  endfunction

  // ----------------------------------------------------------------------------
  // Outstanding list reads
  // ----------------------------------------------------------------------------
  typedef struct {
    longint unsigned addr;
    int              beats;
    int              cookie;
    longint          ready_at;
    int              sent;
  } read_t;

  read_t  reads[$];
  longint cycle;
  int     cross_count;
  int     chain_reads;
  int     wait_count;
  int     status_count[3];
  int     read_count;
  int     fail_count;

  // Pipeline events
  int     take_count;
  int     take_run;
  int     take_run_max;
  longint take_first;
  longint out_last;
  int     out_count;
  int     fill_behind_count;
  int     disp_inside_count;
  int     full_stall_count;
  int     sent_back_s1;
  int     sent_back_s4;
  int     land_full_count;
  int     held_take_count;
  int     held_out_count;

  // Recorded-error flags as the walker sees them, with the cycle each was set
  longint flag_seen[int];
  int     drop_count;
  int     drop_landed_count;
  int     withdraw_count;
  longint out_load_at;
  bit     withdrawn[4];

  function automatic void fail(string why);
    if (fail_count == 0) $display("FAIL %s: %s (cycle %0d)", test_name, why, cycle);
    fail_count++;
  endfunction

  // ----------------------------------------------------------------------------
  // Driver and monitor state
  // ----------------------------------------------------------------------------
  cmd_t   disp_cmd;
  bit     disp_active;
  bit     disp_row_seen;
  bit     chunk_active;
  int     chunk_key;
  int     perf_rr;
  longint perf_free_at;
  int     perf_beats;
  longint perf_first;
  longint perf_last;
  longint perf_bytes;
  longint last_progress;
  int     resets_done;
  bit     release_dispatch;
  int     reset_at;
  int     reset_hold;

  task automatic clear_state();
    cmds.delete();
    expect_map.delete();
    reads.delete();
    active_ids.delete();
    avail_cmd.delete();
    avail_chunk.delete();
    page_err.delete();
    line_err_once.delete();
    page_owner.delete();
    foreach (pool_used[i]) pool_used[i] = 1'b0;
    free_ctx.delete();
    for (int i = 0; i < ctx_pool; i++) free_ctx.push_back((i * 37 + 11) % NUM_CTX);
    inflight     = 0;
    disp_active  = 1'b0;
    chunk_active = 1'b0;
    perf_free_at = 0;
    flag_seen.delete();
    cmd_ctx_err  = '0;
  endtask

  function automatic void finish_cmd(cmd_t c);
    foreach (reads[r]) begin
      if (page_owner.exists(reads[r].addr >> 12) && (page_owner[reads[r].addr>>12] == c.id)) begin
        fail($sformatf("command %0d finished with its list read %h outstanding", c.id, reads[r].addr));
      end
    end
    foreach (c.list_idx[k]) begin
      page_err.delete(pool_page[c.list_idx[k]]);
      page_owner.delete(pool_page[c.list_idx[k]]);
      pool_used[c.list_idx[k]] = 1'b0;
    end
    foreach (active_ids[a]) begin
      if (active_ids[a] == c.id) begin
        active_ids.delete(a);
        break;
      end
    end
    // The context is allocated again only after this point
    if (flag_seen.exists(c.ctx)) begin
      flag_seen.delete(c.ctx);
      cmd_ctx_err[c.ctx] <= 1'b0;
    end
    free_ctx.push_back(c.ctx);
    cmds.delete(c.id);
    inflight--;
    completed++;
  endfunction

  task automatic start_dispatch();
    int pick;
    pick        = $urandom_range(free_ctx.size() - 1, 0);
    disp_cmd    = new_cmd(free_ctx[pick]);
    free_ctx.delete(pick);
    cmds[disp_cmd.id] = disp_cmd;
    started++;
    inflight++;
    disp_active   = 1'b1;
    disp_row_seen = 1'b0;
    cmd_disp_valid  <= 1'b1;
    cmd_disp_ctx    <= 8'(disp_cmd.ctx);
    cmd_disp_sqid   <= disp_cmd.sqid;
    cmd_disp_seq    <= disp_cmd.seq;
    cmd_disp_fw     <= disp_cmd.fw;
    cmd_disp_len    <= 19'(disp_cmd.len);
    cmd_disp_chunks <= 7'(disp_cmd.nchunks);
    cmd_disp_sqe    <= disp_cmd.sqe;
  endtask

  // ----------------------------------------------------------------------------
  // Cycle model
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle++;

    if (!rst_n) begin
      cmd_disp_valid    <= 1'b0;
      cmd_chunk_valid   <= 1'b0;
      dma_prp_rsp_valid <= 1'b0;
      prp_hrd_ready     <= 1'b0;
      prp_chunk_ready   <= 1'b0;
      prp_bedesc_ready  <= 1'b0;
      prp_mbox_ready    <= 1'b0;

      // A dispatch waits on the port in the first cycle after release
      if (release_dispatch && (free_ctx.size() > 0)) begin
        start_dispatch();
        release_dispatch = 1'b0;
      end
    end else begin

      if (dut.prp_eng_wait) wait_count++;

      // Pipeline events, read from the walker for the hazard tests
      if (dut.prp_look_take) begin
        if (take_count == 0) take_first = cycle;
        take_count++;
        take_run++;
        if (take_run > take_run_max) take_run_max = take_run;
      end else begin
        take_run = 0;
      end
      if (dut.prp_eng_fill && dut.prp_pipe_valid[3] &&
          (dut.u_lookup.prp_ctx_s4 == dut.u_lookup.prp_ctx_s5)) begin
        fill_behind_count++;
      end
      if (dut.prp_disp_write && (|dut.prp_pipe_valid)) disp_inside_count++;
      if (dut.prp_pipe_valid[4] && !(dut.prp_eng_out || dut.prp_eng_fill || dut.prp_eng_wait) &&
          ($countones(dut.prp_pipe_valid) == 4)) begin
        full_stall_count++;
      end
      if (dut.prp_rep_s1) sent_back_s1++;
      if (dut.prp_rep_s4) sent_back_s4++;
      if (dut.prp_land_busy && dut.prp_pipe_valid[1] && dut.prp_pipe_valid[2]) land_full_count++;
      if (dut.prp_rep_s1 && dut.prp_land_busy) fail("chunk sent back from S1 by a landing beat");

      // Lookups and outputs while a written dispatch waits on its port
      if ((prp_bedesc_valid && !prp_bedesc_ready) || (prp_mbox_valid && !prp_mbox_ready)) begin
        if (dut.prp_look_take) held_take_count++;
        if (prp_chunk_valid && prp_chunk_ready) held_out_count++;
      end

      // Row write seen for the dispatch on offer
      if (disp_active && cmd_disp_valid && dut.prp_disp_write) begin
        if (dut.prp_ptr_addr != 8'(disp_cmd.ctx)) fail("row written for the wrong context");
        disp_row_seen = 1'b1;
      end

      // Descriptor and mailbox entry
      if (prp_bedesc_valid || prp_mbox_valid) begin
        if (!disp_active) fail("descriptor offered with no dispatch");
        else if (!disp_row_seen) fail("entry released before its PRP row write");
        else if (prp_bedesc_valid && disp_cmd.fw) fail("firmware command sent to the back end");
        else if (prp_mbox_valid && !disp_cmd.fw) fail("hardware command sent to the mailbox");
      end
      if (prp_bedesc_valid && prp_bedesc_ready && disp_active) begin
        // A Flush goes out with no LBA range
        logic        is_flush;
        logic [63:0] want_slba;
        logic [15:0] want_nlb;
        is_flush  = (disp_cmd.sqe[7:0] == 8'h00);
        want_slba = is_flush ? 64'd0 : disp_cmd.sqe[383:320];
        want_nlb  = is_flush ? 16'd0 : disp_cmd.sqe[399:384];
        if ((prp_bedesc_ctx != 8'(disp_cmd.ctx)) || (prp_bedesc_opcode != disp_cmd.sqe[7:0]) ||
            (prp_bedesc_nsid != disp_cmd.sqe[63:32]) || (prp_bedesc_slba != want_slba) ||
            (prp_bedesc_nlb != want_nlb) || (prp_bedesc_fua != disp_cmd.sqe[414]) ||
            (prp_bedesc_cid != disp_cmd.sqe[31:16]) || (prp_bedesc_seq != disp_cmd.seq) ||
            (prp_bedesc_sqid != disp_cmd.sqid) || (prp_bedesc_chunks != 7'(disp_cmd.nchunks))) begin
          fail($sformatf("descriptor fields wrong for command %0d", disp_cmd.id));
        end
      end
      if (prp_mbox_valid && prp_mbox_ready && disp_active) begin
        if ((prp_mbox_ctx != 8'(disp_cmd.ctx)) || (prp_mbox_sqe != disp_cmd.sqe) ||
            (prp_mbox_seq != disp_cmd.seq) || (prp_mbox_sqid != disp_cmd.sqid)) begin
          fail($sformatf("mailbox fields wrong for command %0d", disp_cmd.id));
        end
      end

      // Dispatch accepted, chunks may follow at once
      if (cmd_disp_valid && cmd_disp_ready) begin
        if (!((prp_bedesc_valid && prp_bedesc_ready) || (prp_mbox_valid && prp_mbox_ready))) begin
          fail("dispatch taken without its entry leaving");
        end
        foreach (disp_cmd.order[k]) begin
          if (!perf_mode) begin
            avail_cmd.push_back(disp_cmd.id);
            avail_chunk.push_back(disp_cmd.order[k]);
          end
        end
        active_ids.push_back(disp_cmd.id);
        disp_active = 1'b0;
      end

      // Recorded-error flags: set a while after a list read of the command is
      // issued or starts waiting, and checked against later reads and outputs
      if (prp_hrd_valid) begin
        int hrd_ctx;
        hrd_ctx = int'(prp_hrd_cookie[7:0]);
        if (flag_seen.exists(hrd_ctx) && (cycle >= flag_seen[hrd_ctx] + 1) && prp_hrd_ready) begin
          fail($sformatf("list read of ctx %0d taken %0d cycles after its flag", hrd_ctx, cycle - flag_seen[hrd_ctx]));
        end
        foreach (cmds[id]) begin
          if ((cmds[id].ctx == hrd_ctx) && cmds[id].will_flag && (cmds[id].flag_at < 0)) begin
            cmds[id].flag_at = prp_hrd_ready ? cycle + longint'($urandom_range(60, 1)) : cycle;
          end
        end
      end
      foreach (cmds[id]) begin
        if ((cmds[id].flag_at >= 0) && (cycle >= cmds[id].flag_at) && !flag_seen.exists(cmds[id].ctx)) begin
          flag_seen[cmds[id].ctx] = cycle + 1;
          cmd_ctx_err[cmds[id].ctx] <= 1'b1;
        end
      end
      if (dut.prp_eng_out && dut.u_lookup.prp_drop_s5 && dut.prp_pend_owner_flat[dut.prp_eng_index] &&
          !withdrawn[dut.prp_eng_index]) begin
        drop_landed_count++;
      end
      if (dut.prp_eng_out) withdrawn[dut.prp_eng_index] = 1'b0;
      if (dut.prp_hrd_drop) begin
        withdraw_count++;
        withdrawn[dut.prp_hrd_drop_index] = 1'b1;
      end
      if (prp_chunk_valid && !prp_chunk_skip && flag_seen.exists(int'(prp_chunk_ctx)) &&
          (cycle >= flag_seen[int'(prp_chunk_ctx)] + 2) && (cycle == out_load_at + 1)) begin
        fail($sformatf("ctx %0d chunk %0d resolved %0d cycles after its flag", prp_chunk_ctx, prp_chunk_chunk,
                       cycle - flag_seen[int'(prp_chunk_ctx)]));
      end
      if (dut.prp_eng_out) out_load_at = cycle;

      // Resolved chunk
      if (prp_chunk_valid && prp_chunk_ready) begin
        int      key;
        expect_t x;
        key = int'(prp_chunk_ctx) * 64 + int'(prp_chunk_chunk);
        if (!expect_map.exists(key)) begin
          fail($sformatf("unexpected chunk ctx %0d chunk %0d", prp_chunk_ctx, prp_chunk_chunk));
        end else begin
          x = expect_map[key];
          // A flagged chunk may leave dropped, with no status or segment of its own
          if (flag_seen.exists(int'(prp_chunk_ctx)) && prp_chunk_skip && (prp_chunk_status == STS_OK) &&
              ((prp_chunk_seg0_addr != 64'h0) || (prp_chunk_seg1_addr != 64'h0))) begin
            fail($sformatf("dropped ctx %0d chunk %0d carries a segment", prp_chunk_ctx, prp_chunk_chunk));
          end
          if (flag_seen.exists(int'(prp_chunk_ctx)) && prp_chunk_skip && (prp_chunk_status == STS_OK) && !x.skip) begin
            drop_count++;
            x.skip   = 1'b1;
            x.status = STS_OK;
          end
          if ((prp_chunk_status != x.status) || (prp_chunk_skip != x.skip) || (prp_chunk_dir != x.dir) ||
              (prp_chunk_buf_addr != x.buf_addr) || (int'(prp_chunk_nbytes) != x.nbytes) ||
              (prp_chunk_fw != x.fw)) begin
            fail($sformatf("ctx %0d chunk %0d: status %h skip %0d, expected %h skip %0d",
                           prp_chunk_ctx, prp_chunk_chunk, prp_chunk_status, prp_chunk_skip,
                           x.status, x.skip));
          end else if (!x.skip) begin
            if ((prp_chunk_seg0_addr != x.seg0) || (int'(prp_chunk_seg0_len) != x.len0) ||
                ((x.len0 < x.nbytes) && (prp_chunk_seg1_addr != x.seg1))) begin
              fail($sformatf("ctx %0d chunk %0d: segments %h/%0d %h, expected %h/%0d %h",
                             prp_chunk_ctx, prp_chunk_chunk, prp_chunk_seg0_addr, prp_chunk_seg0_len,
                             prp_chunk_seg1_addr, x.seg0, x.len0, x.seg1));
            end
          end
          expect_map.delete(key);
          last_progress = cycle;
          out_count++;
          out_last = cycle;
          if (prp_chunk_status == STS_XFER) status_count[LOOK_HOST]++;
          else if (prp_chunk_status == STS_OFFSET) status_count[LOOK_OFFSET]++;
          else status_count[LOOK_OK]++;
          if (perf_mode) begin
            if (perf_first < 0) perf_first = cycle;
            perf_bytes = perf_bytes + longint'(prp_chunk_nbytes);
            // The host channel moves one 32-byte beat per cycle
            perf_beats   = (int'(prp_chunk_nbytes) + 31) / 32;
            perf_free_at = cycle + longint'(perf_beats);
            perf_last    = perf_free_at;
          end
          if (cmds.exists(x.cmd_id)) begin
            cmds[x.cmd_id].chunks_left--;
            if (cmds[x.cmd_id].chunks_left == 0) finish_cmd(cmds[x.cmd_id]);
          end
        end
      end

      // Chunk taken
      if (cmd_chunk_valid && cmd_chunk_ready) begin
        chunk_active = 1'b0;
      end

      // List read request
      if (prp_hrd_valid && prp_hrd_ready) begin
        read_t           rd;
        longint unsigned page;
        page = prp_hrd_addr >> 12;
        read_count++;
        if ((prp_hrd_addr[11:0] == 12'hFE0) && (prp_hrd_beats == 5'd1)) chain_reads++;
        if (expect_no_reads) fail("list read issued although every chunk is skipped");
        if (!page_owner.exists(page)) begin
          fail($sformatf("list read at %h outside every live list", prp_hrd_addr));
        end
        if (((prp_hrd_addr & 64'hFE0) + 64'(prp_hrd_beats) * 32) > 64'h1000) fail("list read crosses a page");
        foreach (reads[r]) begin
          if (reads[r].cookie == int'(prp_hrd_cookie)) fail("cookie reused while outstanding");
        end
        rd.addr     = prp_hrd_addr & ~64'h1F;
        rd.beats    = int'(prp_hrd_beats);
        rd.cookie   = int'(prp_hrd_cookie);
        rd.ready_at = cycle + longint'($urandom_range(lat_max, lat_min));
        rd.sent     = 0;
        reads.push_back(rd);
      end

      // Response beat for the next cycle
      dma_prp_rsp_valid <= 1'b0;
      if (!chance(pct_rsp_idle)) begin
        int ready_list[$];
        ready_list.delete();
        foreach (reads[r]) begin
          if (reads[r].ready_at <= cycle) ready_list.push_back(r);
        end
        if (ready_list.size() > 0) begin
          int              r;
          longint unsigned line;
          logic [255:0]    data;
          r    = ready_list[$urandom_range(ready_list.size() - 1, 0)];
          line = reads[r].addr + longint'(32 * reads[r].sent);
          for (int q = 0; q < 4; q++) data[q*64+:64] = read_qword(line + longint'(8 * q));
          dma_prp_rsp_valid <= 1'b1;
          dma_rsp_cookie    <= 10'(reads[r].cookie);
          dma_rsp_beat      <= 4'(reads[r].sent);
          dma_rsp_data      <= data;
          dma_rsp_err       <= page_err.exists(line >> 12) || line_err_once.exists(line);
          line_err_once.delete(line);
          dma_rsp_last      <= (reads[r].sent == reads[r].beats - 1);
          reads[r].sent = reads[r].sent + 1;
          if (reads[r].sent == reads[r].beats) reads.delete(r);
        end
      end

      // New dispatch
      if (!disp_active && (started < num_cmds) && (inflight < max_inflight) && (free_ctx.size() > 0)) begin
        start_dispatch();
      end else if (!disp_active) begin
        cmd_disp_valid <= 1'b0;
      end

      // Perf order: next chunk of each active command in turn
      if (perf_mode && !chunk_active && (active_ids.size() > 0)) begin
        for (int t = 0; t < active_ids.size(); t++) begin
          int   a;
          cmd_t c;
          a = (perf_rr + t) % active_ids.size();
          c = cmds[active_ids[a]];
          if (c.next_chunk < c.nchunks) begin
            avail_cmd.push_back(c.id);
            avail_chunk.push_back(c.order[c.next_chunk]);
            c.next_chunk++;
            perf_rr = a + 1;
            break;
          end
        end
      end

      // New chunk, shuffled across commands
      if (!chunk_active && (avail_cmd.size() > 0) && !chance(pct_chunk_gap) &&
          (!chunks_after_dispatch || ((started == num_cmds) && !disp_active))) begin
        int          pick;
        int          k;
        int          nbytes;
        bit          skip;
        logic [31:0] buf_addr;
        cmd_t        c;
        pick     = (perf_mode || in_order) ? 0 : $urandom_range(avail_cmd.size() - 1, 0);
        c        = cmds[avail_cmd[pick]];
        k        = avail_chunk[pick];
        avail_cmd.delete(pick);
        avail_chunk.delete(pick);
        nbytes   = c.len - k * PAGE_BYTES;
        if (nbytes > PAGE_BYTES) nbytes = PAGE_BYTES;
        skip     = c.skip_all || chance(pct_skip / 2);
        buf_addr = {20'($urandom_range(32'hFFFFF, 0)), 12'h000};
        if (expect_map.exists(c.ctx * 64 + k)) fail($sformatf("chunk %0d of ctx %0d issued twice", k, c.ctx));
        expect_map[c.ctx * 64 + k] = model_chunk(c, k, nbytes, skip, buf_addr);
        chunk_active = 1'b1;
        cmd_chunk_valid     <= 1'b1;
        cmd_chunk_ctx       <= 8'(c.ctx);
        cmd_chunk_chunk     <= 6'(k);
        cmd_chunk_dir       <= c.dir;
        cmd_chunk_buf_addr  <= buf_addr;
        cmd_chunk_nbytes    <= 13'(nbytes);
        cmd_chunk_total_len <= 19'(c.len);
        cmd_chunk_skip      <= skip;
        cmd_chunk_fw        <= c.fw;
      end else if (!chunk_active) begin
        cmd_chunk_valid <= 1'b0;
      end

      // Backpressure
      prp_hrd_ready    <= chance(pct_hrd_ready);
      if (desc_hold) begin
        prp_bedesc_ready <= ((cycle % 700) >= 600);
        prp_mbox_ready   <= ((cycle % 900) >= 800);
      end else begin
        prp_bedesc_ready <= chance(pct_desc_ready);
        prp_mbox_ready   <= chance(pct_desc_ready);
      end
      if (perf_mode) begin
        prp_chunk_ready <= (cycle + 1 >= perf_free_at);
      end else begin
        prp_chunk_ready <= chance(pct_chunk_ready);
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Test sequence
  // ----------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "prp_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    configure();

    pool_page = new[page_pool];
    pool_used = new[page_pool];
    foreach (pool_page[i]) pool_page[i] = random_page();

    cycle         = 0;
    next_id       = 0;
    started       = 0;
    completed     = 0;
    read_count    = 0;
    cross_count   = 0;
    chain_reads   = 0;
    wait_count    = 0;
    status_count  = '{0, 0, 0};
    fail_count    = 0;
    perf_rr       = 0;
    perf_first    = -1;
    perf_last     = 0;
    perf_bytes    = 0;
    last_progress = 0;
    resets_done   = 0;
    release_dispatch = 1'b0;
    take_count        = 0;
    take_run          = 0;
    take_run_max      = 0;
    take_first        = 0;
    out_last          = 0;
    out_count         = 0;
    fill_behind_count = 0;
    disp_inside_count = 0;
    full_stall_count  = 0;
    sent_back_s1      = 0;
    sent_back_s4      = 0;
    land_full_count   = 0;
    held_take_count   = 0;
    held_out_count    = 0;
    drop_count        = 0;
    drop_landed_count = 0;
    withdraw_count    = 0;
    out_load_at       = -10;
    clear_state();

    #1 rst_n = 1'b0;
    cmd_disp_valid    = 1'b0;
    cmd_chunk_valid   = 1'b0;
    dma_prp_rsp_valid = 1'b0;
    prp_hrd_ready     = 1'b0;
    prp_chunk_ready   = 1'b0;
    prp_bedesc_ready  = 1'b0;
    prp_mbox_ready    = 1'b0;

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    while ((completed < num_cmds) && (fail_count == 0)) begin
      @(posedge clk);
      if ((num_resets > resets_done) && (started >= (resets_done + 1) * num_cmds / (num_resets + 1))) begin
        // Reset in mid-traffic: whatever was inside is lost, and traffic
        // restarts in the first cycle after release
        @(negedge clk);
        rst_n             = 1'b0;
        cmd_disp_valid    = 1'b0;
        cmd_chunk_valid   = 1'b0;
        dma_prp_rsp_valid = 1'b0;
        repeat (3) @(posedge clk);
        @(negedge clk);
        completed = completed + inflight;
        clear_state();
        release_dispatch = 1'b1;
        @(posedge clk);
        #1 rst_n = 1'b1;
        resets_done++;
        last_progress = cycle;
      end
      if (cycle - last_progress > 50000) fail("no chunk came out for 50000 cycles");
    end

    repeat (20) @(posedge clk);
    if ((fail_count == 0) && (reads.size() != 0)) fail("list reads left outstanding");
    if ((fail_count == 0) && (expect_map.size() != 0)) fail("chunks left inside");

    if (perf_mode && (fail_count == 0)) begin
      real rate;
      rate = real'(perf_bytes) / real'(perf_last - perf_first);
      $display("prp %s: %0d bytes in %0d cycles, %.2f bytes/cycle, %0d list reads", test_name, perf_bytes,
               perf_last - perf_first, rate, read_count);
      if (rate < 22.0) fail($sformatf("%.2f bytes/cycle is below 22", rate));
    end else begin
      $display("prp %s: %0d commands, %0d list reads, %0d chain pointer reads, %0d chunks across a chain,",
               test_name, num_cmds, read_count, chain_reads, cross_count);
      $display("prp %s: %0d waits, chunk status ok %0d, data transfer error %0d, PRP offset invalid %0d",
               test_name, wait_count, status_count[LOOK_OK], status_count[LOOK_HOST], status_count[LOOK_OFFSET]);
    end

    $display("prp %s: %0d takes, longest run %0d, %0d fills behind a chunk past its window,", test_name,
             take_count, take_run_max, fill_behind_count);
    $display("prp %s: %0d dispatches inside, %0d stalled cycles with four chunks inside,", test_name,
             disp_inside_count, full_stall_count);
    $display("prp %s: %0d and %0d chunks sent back from S1 and S4", test_name, sent_back_s1, sent_back_s4);
    $display("prp %s: %0d landing beats behind full S2 and S3, %0d takes and %0d outputs beside a held dispatch",
             test_name, land_full_count, held_take_count, held_out_count);
    if ((fail_count == 0) && (test_name == "prp_stream")) begin
      real rate;
      rate = real'(out_count) / real'(out_last - take_first + 1);
      $display("prp %s: %0d chunks in %0d cycles, %.3f chunks per cycle", test_name, out_count,
               out_last - take_first + 1, rate);
      if (take_run_max < 4) fail($sformatf("longest run of takes on consecutive cycles is %0d", take_run_max));
    end

    // The corner cases each test is there for must have happened
    if ((fail_count == 0) && (test_name == "prp_fill_behind") &&
        ((fill_behind_count == 0) || (wait_count == 0))) begin
      fail("no fill was issued with a chunk of its context past its window read, or no chunk waited");
    end
    if ((fail_count == 0) && (test_name == "prp_disp_behind") && (disp_inside_count == 0)) begin
      fail("no dispatch wrote a row while chunks were inside");
    end
    if ((fail_count == 0) && (test_name == "prp_out_stall") &&
        ((full_stall_count == 0) || (sent_back_s1 == 0) || (sent_back_s4 == 0))) begin
      fail("the decision stage never stalled with four chunks inside, or S1 or S4 never sent a chunk back");
    end
    if ((fail_count == 0) && (test_name == "prp_chain") && ((cross_count == 0) || (chain_reads == 0))) begin
      fail("no chunk crossed a chained list page");
    end
    if ((fail_count == 0) && (test_name == "prp_list_err_once") &&
        ((wait_count == 0) || (status_count[LOOK_HOST] != 9) || (read_count != 4))) begin
      fail($sformatf("%0d waits, %0d failed chunks and %0d list reads, expected waits, 9 and 4",
                     wait_count, status_count[LOOK_HOST], read_count));
    end
    if ((fail_count == 0) && (test_name == "prp_land_race") && (land_full_count == 0)) begin
      fail("no list beat landed with S2 and S3 full");
    end
    if ((fail_count == 0) && (test_name == "prp_desc_hold") && ((held_take_count == 0) || (held_out_count == 0))) begin
      fail("no chunk was taken or left while a written dispatch waited");
    end
    if ((fail_count == 0) && (test_name == "prp_drop_wait")) begin
      $display("prp %s: %0d chunks dropped, %0d of them after their list read landed, %0d reads withdrawn",
               test_name, drop_count, drop_landed_count, withdraw_count);
      if ((drop_landed_count == 0) || (withdraw_count == 0)) begin
        fail("no dropped chunk had its list read landed, or no waiting read was withdrawn");
      end
    end
    if ((fail_count == 0) && (test_name == "prp_errors") &&
        ((status_count[LOOK_HOST] == 0) || (status_count[LOOK_OFFSET] == 0))) begin
      fail("an error kind was never seen");
    end

    if (fail_count == 0) $display("PASS %s", test_name);
    $finish;
  end

endmodule
