// ============================================================================
// csh_cmd_freelist.v
// Context free list with flop prefetch
// ============================================================================

module csh_cmd_freelist (
  clk,
  rst_n,
  cmd_free_valid_s0,
  cmd_free_ctx_s0,
  cmd_pop_s0,
  cmd_head_valid_s0,
  cmd_head_ctx_s0,
  cmd_init_busy_s0,
  cmd_init_index_s0,
  cmd_init_done,
  cmd_free_count
);

  parameter NUM_CTX = 256;

  `include "csh_params.vh"
  `include "csh_ram_shapes.vh"
  `include "csh_clog2.vh"
  `include "csh_cmd_defs.vh"

  localparam CTX_AW = csh_clog2(NUM_CTX);
  localparam COUNT_W = csh_clog2(NUM_CTX + 1);
  localparam PF_CNT_W = csh_clog2(CSH_CMD_PREFETCH_DEPTH + 1);

  localparam integer LAST_INT = NUM_CTX - 1;
  localparam integer CTX_INT = NUM_CTX;
  localparam integer PF_INT = CSH_CMD_PREFETCH_DEPTH;
  localparam [CTX_AW-1:0] CTX_LAST = LAST_INT[CTX_AW-1:0];
  localparam [COUNT_W-1:0] COUNT_ALL = CTX_INT[COUNT_W-1:0];
  localparam [PF_CNT_W-1:0] PF_FULL = PF_INT[PF_CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire cmd_free_valid_s0;
  input wire [CSH_CTX_W-1:0] cmd_free_ctx_s0;
  input wire cmd_pop_s0;
  output wire cmd_head_valid_s0;
  output wire [CSH_CTX_W-1:0] cmd_head_ctx_s0;
  output wire cmd_init_busy_s0;
  output wire [CTX_AW-1:0] cmd_init_index_s0;
  output wire cmd_init_done;
  output wire [COUNT_W-1:0] cmd_free_count;

  reg cmd_init_busy_q;
  reg [CTX_AW-1:0] cmd_init_index_q;
  reg cmd_init_done_q;
  reg [CTX_AW-1:0] cmd_wr_ptr_q;
  reg [CTX_AW-1:0] cmd_rd_ptr_q;
  reg [COUNT_W-1:0] cmd_ram_count_q;
  reg cmd_land_s1;

  wire [CSH_CTX_W-1:0] cmd_ram_rdata_s1;
  wire cmd_pf_in_ready;
  wire [PF_CNT_W-1:0] cmd_pf_count;

  // ----------------------------------------------------------------------------
  // Push steering
  // ----------------------------------------------------------------------------
  // A push goes straight into the prefetch when it has room and no read lands
  // this cycle. The bypass is safe because contexts leave the pool in any order.
  // Otherwise the push takes the RAM port and the refill read waits a cycle.
  wire cmd_push_s0 = cmd_free_valid_s0 && !cmd_init_busy_q;
  wire cmd_bypass_s0 = cmd_push_s0 && !cmd_land_s1 && cmd_pf_in_ready;
  wire cmd_push_ram_s0 = cmd_push_s0 && !cmd_bypass_s0;

  wire cmd_pf_in_valid = cmd_land_s1 || cmd_bypass_s0;
  wire [CSH_CTX_W-1:0] cmd_pf_in_data = cmd_land_s1 ? cmd_ram_rdata_s1 : cmd_free_ctx_s0;

  // ----------------------------------------------------------------------------
  // Refill read
  // ----------------------------------------------------------------------------
  wire [PF_CNT_W:0] cmd_pf_next = {1'b0, cmd_pf_count} + {{PF_CNT_W{1'b0}}, cmd_pf_in_valid} -
                                  {{PF_CNT_W{1'b0}}, cmd_pop_s0};

  wire cmd_rd_issue_s0 = !cmd_init_busy_q &&
                         !cmd_push_ram_s0 &&
                         (cmd_ram_count_q != {COUNT_W{1'b0}}) &&
                         (cmd_pf_next < {1'b0, PF_FULL});

  // ----------------------------------------------------------------------------
  // Free list RAM
  // ----------------------------------------------------------------------------
  wire cmd_ram_ce = cmd_init_busy_q || cmd_push_ram_s0 || cmd_rd_issue_s0;
  wire cmd_ram_we = cmd_init_busy_q || cmd_push_ram_s0;
  wire [CTX_AW-1:0] cmd_ram_addr = cmd_init_busy_q ? cmd_init_index_q : cmd_push_ram_s0 ? cmd_wr_ptr_q : cmd_rd_ptr_q;
  wire [CSH_CTX_W-1:0] cmd_init_ctx;
  wire [CSH_CTX_W-1:0] cmd_ram_wdata = cmd_init_busy_q ? cmd_init_ctx : cmd_free_ctx_s0;

  generate
    if (CSH_CTX_W > CTX_AW) begin : g_ctx_pad
      assign cmd_init_ctx = {{(CSH_CTX_W - CTX_AW) {1'b0}}, cmd_init_index_q};
    end else begin : g_ctx_full
      assign cmd_init_ctx = cmd_init_index_q[CSH_CTX_W-1:0];
    end
  endgenerate

  csh_ram_sp #(
    .DEPTH(NUM_CTX),
    .WIDTH(CSH_CTX_W),
    .SHAPE(CSH_SHAPE_RAM_512X8)
  ) u_ram (
    .clk      (clk),
    .ram_ce   (cmd_ram_ce),
    .ram_we   (cmd_ram_we),
    .ram_addr (cmd_ram_addr),
    .ram_wdata(cmd_ram_wdata),
    .ram_rdata(cmd_ram_rdata_s1)
  );

  // ----------------------------------------------------------------------------
  // Prefetch
  // ----------------------------------------------------------------------------
  csh_fifo #(
    .WIDTH(CSH_CTX_W),
    .DEPTH(CSH_CMD_PREFETCH_DEPTH)
  ) u_prefetch (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (cmd_pf_in_valid),
    .in_ready  (cmd_pf_in_ready),
    .in_data   (cmd_pf_in_data),
    .out_valid (cmd_head_valid_s0),
    .out_ready (cmd_pop_s0),
    .out_data  (cmd_head_ctx_s0),
    .fifo_count(cmd_pf_count)
  );

  // ----------------------------------------------------------------------------
  // Fill after reset and ring pointers
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_init_busy_q  <= 1'b1;
      cmd_init_index_q <= {CTX_AW{1'b0}};
      cmd_init_done_q  <= 1'b0;
      cmd_wr_ptr_q     <= {CTX_AW{1'b0}};
      cmd_rd_ptr_q     <= {CTX_AW{1'b0}};
      cmd_ram_count_q  <= {COUNT_W{1'b0}};
      cmd_land_s1      <= 1'b0;
    end else begin
      cmd_land_s1 <= cmd_rd_issue_s0;

      if (cmd_init_busy_q) begin
        cmd_init_index_q <= cmd_init_index_q + 1'b1;
        if (cmd_init_index_q == CTX_LAST) begin
          cmd_init_busy_q <= 1'b0;
          cmd_ram_count_q <= COUNT_ALL;
        end
      end else begin
        cmd_ram_count_q <= cmd_ram_count_q + {{(COUNT_W - 1) {1'b0}}, cmd_push_ram_s0} -
                           {{(COUNT_W - 1) {1'b0}}, cmd_rd_issue_s0};
      end

      if (cmd_push_ram_s0) begin
        cmd_wr_ptr_q <= (cmd_wr_ptr_q == CTX_LAST) ? {CTX_AW{1'b0}} : cmd_wr_ptr_q + 1'b1;
      end

      if (cmd_rd_issue_s0) begin
        cmd_rd_ptr_q <= (cmd_rd_ptr_q == CTX_LAST) ? {CTX_AW{1'b0}} : cmd_rd_ptr_q + 1'b1;
      end

      // Ready once the prefetch is full, or holds every context of a tiny pool
      if (!cmd_init_busy_q && ((cmd_pf_count == PF_FULL) || (cmd_ram_count_q == {COUNT_W{1'b0}}))) begin
        cmd_init_done_q <= 1'b1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------
  assign cmd_init_busy_s0 = cmd_init_busy_q;
  assign cmd_init_index_s0 = cmd_init_index_q;
  assign cmd_init_done = cmd_init_done_q;
  assign cmd_free_count    = cmd_ram_count_q +
                             {{(COUNT_W - PF_CNT_W) {1'b0}}, cmd_pf_count} +
                             {{(COUNT_W - 1) {1'b0}}, cmd_land_s1};

endmodule
