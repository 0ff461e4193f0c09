// ============================================================================
// csh_cmd_freelist_formal.sv
// Context free list proof wrapper
// ============================================================================

module csh_cmd_freelist_formal (
    clk,
    free_valid,
    free_ctx,
    pop
);

  localparam NCTX = 8;

`include "csh_params.vh"
`include "csh_cmd_defs.vh"

  input wire                 clk;
  input wire                 free_valid;
  input wire [CSH_CTX_W-1:0] free_ctx;
  input wire                 pop;

  // ----------------------------------------------------------------------------
  // Reset
  // ----------------------------------------------------------------------------
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  wire rst_n = started_q;

  // ----------------------------------------------------------------------------
  // Unit under proof
  // ----------------------------------------------------------------------------
  wire                 head_valid;
  wire [CSH_CTX_W-1:0] head_ctx;
  wire                 init_busy;
  wire [2:0]           init_index;
  wire                 init_done;
  wire [3:0]           free_count;

  csh_cmd_freelist #(
      .NUM_CTX(NCTX)
  ) u_freelist (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_free_valid_s0(free_valid),
      .cmd_free_ctx_s0  (free_ctx),
      .cmd_pop_s0       (pop),
      .cmd_head_valid_s0(head_valid),
      .cmd_head_ctx_s0  (head_ctx),
      .cmd_init_busy_s0 (init_busy),
      .cmd_init_index_s0(init_index),
      .cmd_init_done    (init_done),
      .cmd_free_count   (free_count)
  );

  // ----------------------------------------------------------------------------
  // Storage against the copies of the property module
  // ----------------------------------------------------------------------------
  // The rows of the list ring, the rows filled so far at reset and the
  // prefetch slots that hold entries agree with the copies. These lemmas
  // name flops of the proof models, so they stay here.
  wire [2:0] rd_ptr   = u_freelist.cmd_rd_ptr_q;
  wire [3:0] ring_len = u_freelist.cmd_ram_count_q;
  wire [1:0] pf_rd    = u_freelist.u_prefetch.fifo_rd_ptr;
  wire [2:0] pf_len   = u_freelist.cmd_pf_count;
  logic      store_ok;

  always_comb begin
    store_ok = 1'b1;
    for (int k = 0; k < NCTX; k++) begin
      if ((init_busy ? (k < 32'(init_index)) : (k < 32'(ring_len))) &&
          (u_freelist.u_ram.mem[3'(32'(rd_ptr) + k)] !=
           u_freelist.u_csh_cmd_freelist_props.rows_q[3'(32'(rd_ptr) + k)*CSH_CTX_W+:CSH_CTX_W])) begin
        store_ok = 1'b0;
      end
    end
    for (int j = 0; j < CSH_CMD_PREFETCH_DEPTH; j++) begin
      if ((j < 32'(pf_len)) &&
          (u_freelist.u_prefetch.fifo_mem[2'(32'(pf_rd) + j)] !=
           u_freelist.u_csh_cmd_freelist_props.slots_q[2'(32'(pf_rd) + j)*CSH_CTX_W+:CSH_CTX_W])) begin
        store_ok = 1'b0;
      end
    end
  end

  a_lemma_store :
  assert property (@(posedge clk) !rst_n || store_ok);

  // ----------------------------------------------------------------------------
  // Reachability
  // ----------------------------------------------------------------------------
  logic [NCTX-1:0] used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else if (pop) begin
      used_q[head_ctx[2:0]] <= 1'b1;
    end
  end

  c_reuse :
  cover property (@(posedge clk) rst_n && pop && used_q[head_ctx[2:0]]);

endmodule
