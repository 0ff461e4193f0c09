// ============================================================================
// csh_prp_pending.v
// PRP walker pending chunk table
// ============================================================================

module csh_prp_pending (
  clk,
  rst_n,
  cmd_chunk_valid,
  cmd_chunk_ready,
  cmd_chunk_ctx,
  cmd_chunk_chunk,
  cmd_chunk_dir,
  cmd_chunk_buf_addr,
  cmd_chunk_nbytes,
  cmd_chunk_total_len,
  cmd_chunk_skip,
  cmd_chunk_fw,
  prp_look_valid,
  prp_look_take,
  prp_look_index,
  prp_look_ctx,
  prp_look_chunk,
  prp_look_nbytes,
  prp_look_total_len,
  prp_look_skip,
  prp_look_host_err,
  prp_rep_s1,
  prp_rep_s4,
  prp_rep_index_s1,
  prp_rep_index_s4,
  prp_eng_index,
  prp_eng_chunk,
  prp_eng_dir,
  prp_eng_buf_addr,
  prp_eng_fw,
  prp_eng_blocked,
  prp_eng_out,
  prp_eng_fill,
  prp_eng_wait,
  prp_eng_fill_tag,
  prp_hrd_drop,
  prp_hrd_drop_index,
  prp_land_valid_s1,
  prp_land_index_s1,
  prp_land_err_s1,
  prp_land_last_s1,
  prp_land_ctx_s1,
  prp_land_tag_s1,
  prp_pend_state_flat,
  prp_pend_ctx_flat,
  prp_pend_owner_flat
);

  `include "csh_params.vh"
  `include "csh_prp_defs.vh"

  localparam NUM = CSH_PRP_PEND_NUM;
  localparam IW = CSH_PRP_PEND_W;

  input wire clk;
  input wire rst_n;

  input wire cmd_chunk_valid;
  output wire cmd_chunk_ready;
  input wire [CSH_CTX_W-1:0] cmd_chunk_ctx;
  input wire [CSH_CHUNK_W-1:0] cmd_chunk_chunk;
  input wire cmd_chunk_dir;
  input wire [CSH_BUF_AW-1:0] cmd_chunk_buf_addr;
  input wire [CSH_CHUNK_LEN_W-1:0] cmd_chunk_nbytes;
  input wire [CSH_XFER_W-1:0] cmd_chunk_total_len;
  input wire cmd_chunk_skip;
  input wire cmd_chunk_fw;

  output wire prp_look_valid;
  input wire prp_look_take;
  output wire [IW-1:0] prp_look_index;
  output wire [CSH_CTX_W-1:0] prp_look_ctx;
  output wire [CSH_CHUNK_W-1:0] prp_look_chunk;
  output wire [CSH_CHUNK_LEN_W-1:0] prp_look_nbytes;
  output wire [CSH_XFER_W-1:0] prp_look_total_len;
  output wire prp_look_skip;
  output wire prp_look_host_err;
  input wire prp_rep_s1;
  input wire prp_rep_s4;
  input wire [IW-1:0] prp_rep_index_s1;
  input wire [IW-1:0] prp_rep_index_s4;

  input wire [IW-1:0] prp_eng_index;
  output wire [CSH_CHUNK_W-1:0] prp_eng_chunk;
  output wire prp_eng_dir;
  output wire [CSH_BUF_AW-1:0] prp_eng_buf_addr;
  output wire prp_eng_fw;
  output wire prp_eng_blocked;
  input wire prp_eng_out;
  input wire prp_eng_fill;
  input wire prp_eng_wait;
  input wire [CSH_PRP_TAG_W-1:0] prp_eng_fill_tag;
  input wire prp_hrd_drop;
  input wire [IW-1:0] prp_hrd_drop_index;

  input wire prp_land_valid_s1;
  input wire [IW-1:0] prp_land_index_s1;
  input wire prp_land_err_s1;
  input wire prp_land_last_s1;
  output wire [CSH_CTX_W-1:0] prp_land_ctx_s1;
  output wire [CSH_PRP_TAG_W-1:0] prp_land_tag_s1;

  output wire [NUM*CSH_PRP_PST_W-1:0] prp_pend_state_flat;
  output wire [NUM*CSH_CTX_W-1:0] prp_pend_ctx_flat;
  output wire [NUM-1:0] prp_pend_owner_flat;

  // ----------------------------------------------------------------------------
  // Table
  // ----------------------------------------------------------------------------
  reg [  CSH_PRP_PST_W-1:0] prp_pend_state   [0:NUM-1];
  reg                       prp_pend_owner   [0:NUM-1];
  reg                       prp_pend_host_err[0:NUM-1];
  reg [      CSH_CTX_W-1:0] prp_pend_ctx     [0:NUM-1];
  reg [    CSH_CHUNK_W-1:0] prp_pend_chunk   [0:NUM-1];
  reg                       prp_pend_dir     [0:NUM-1];
  reg [     CSH_BUF_AW-1:0] prp_pend_buf_addr[0:NUM-1];
  reg [CSH_CHUNK_LEN_W-1:0] prp_pend_nbytes  [0:NUM-1];
  reg [     CSH_XFER_W-1:0] prp_pend_total   [0:NUM-1];
  reg                       prp_pend_fw      [0:NUM-1];
  reg                       prp_pend_skip    [0:NUM-1];
  reg [  CSH_PRP_TAG_W-1:0] prp_pend_tag     [0:NUM-1];

  // Lowest set bit of a request vector as an index
  function [IW-1:0] first_index;
    input [NUM-1:0] value;
    integer bit_pos;
    reg     found;
    begin
      first_index = {IW{1'b0}};
      found       = 1'b0;
      for (bit_pos = 0; bit_pos < NUM; bit_pos = bit_pos + 1) begin
        if (value[bit_pos] && !found) begin
          first_index = bit_pos[IW-1:0];
          found       = 1'b1;
        end
      end
    end
  endfunction

  // ----------------------------------------------------------------------------
  // State vectors
  // ----------------------------------------------------------------------------
  wire [NUM-1:0] prp_pend_free;
  wire [NUM-1:0] prp_pend_look;
  wire [NUM-1:0] prp_pend_block;
  wire [NUM-1:0] prp_pend_wake;

  genvar entry;
  generate
    for (entry = 0; entry < NUM; entry = entry + 1) begin : g_vec
      localparam [IW-1:0] ENTRY_ID = entry;

      assign prp_pend_free[entry] = (prp_pend_state[entry] == CSH_PRP_PST_FREE);
      assign prp_pend_look[entry] = (prp_pend_state[entry] == CSH_PRP_PST_LOOK);

      assign prp_pend_block[entry] = (ENTRY_ID != prp_eng_index) &&
                                     (prp_pend_ctx[entry] == prp_pend_ctx[prp_eng_index]) &&
                                     ((prp_pend_state[entry] == CSH_PRP_PST_FILL) || prp_pend_owner[entry]);

      assign prp_pend_wake[entry] = prp_eng_out &&
                                    (prp_pend_state[entry] == CSH_PRP_PST_WAIT) &&
                                    (prp_pend_ctx[entry] == prp_pend_ctx[prp_eng_index]);

      assign prp_pend_state_flat[entry*CSH_PRP_PST_W+:CSH_PRP_PST_W] = prp_pend_state[entry];
      assign prp_pend_ctx_flat[entry*CSH_CTX_W+:CSH_CTX_W] = prp_pend_ctx[entry];
      assign prp_pend_owner_flat[entry] = prp_pend_owner[entry];
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Allocation
  // ----------------------------------------------------------------------------
  // The chunk ready is gated by a flop that sets after reset rather than by
  // rst_n, so the port has no logic path from rst_n
  reg prp_pend_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prp_pend_run_q <= 1'b0;
    end else begin
      prp_pend_run_q <= 1'b1;
    end
  end

  wire          prp_alloc = cmd_chunk_valid && cmd_chunk_ready;
  wire [IW-1:0] prp_alloc_index = first_index(prp_pend_free);

  assign cmd_chunk_ready = prp_pend_run_q && (|prp_pend_free);

  // ----------------------------------------------------------------------------
  // Lookup selection
  // ----------------------------------------------------------------------------
  wire [NUM-1:0] prp_look_grant;

  csh_rr_arb #(
    .NUM(NUM)
  ) u_look_arb (
    .clk       (clk),
    .rst_n     (rst_n),
    .arb_req   (prp_pend_look),
    .arb_grant (prp_look_grant),
    .arb_accept(prp_look_take)
  );

  assign prp_look_valid     = |prp_pend_look;
  assign prp_look_index     = first_index(prp_look_grant);
  assign prp_look_ctx       = prp_pend_ctx[prp_look_index];
  assign prp_look_chunk     = prp_pend_chunk[prp_look_index];
  assign prp_look_nbytes    = prp_pend_nbytes[prp_look_index];
  assign prp_look_total_len = prp_pend_total[prp_look_index];
  assign prp_look_skip      = prp_pend_skip[prp_look_index];
  assign prp_look_host_err  = prp_pend_host_err[prp_look_index];

  // ----------------------------------------------------------------------------
  // Decision stage view of its entry
  // ----------------------------------------------------------------------------
  assign prp_eng_chunk      = prp_pend_chunk[prp_eng_index];
  assign prp_eng_dir        = prp_pend_dir[prp_eng_index];
  assign prp_eng_buf_addr   = prp_pend_buf_addr[prp_eng_index];
  assign prp_eng_fw         = prp_pend_fw[prp_eng_index];
  assign prp_eng_blocked    = |prp_pend_block;

  // ----------------------------------------------------------------------------
  // Landing view of its entry
  // ----------------------------------------------------------------------------
  assign prp_land_ctx_s1    = prp_pend_ctx[prp_land_index_s1];
  assign prp_land_tag_s1    = prp_pend_tag[prp_land_index_s1];

  // ----------------------------------------------------------------------------
  // Entry control
  // ----------------------------------------------------------------------------
  generate
    for (entry = 0; entry < NUM; entry = entry + 1) begin : g_entry
      localparam [IW-1:0] ENTRY_ID = entry;

      wire entry_alloc = prp_alloc && (prp_alloc_index == ENTRY_ID);
      wire entry_take = prp_look_take && (prp_look_index == ENTRY_ID);
      wire entry_eng = (prp_eng_index == ENTRY_ID);
      wire entry_rep = (prp_rep_s1 && (prp_rep_index_s1 == ENTRY_ID)) || (prp_rep_s4 && (prp_rep_index_s4 == ENTRY_ID));
      wire entry_land = prp_land_valid_s1 && (prp_land_index_s1 == ENTRY_ID);
      wire entry_drop = prp_hrd_drop && (prp_hrd_drop_index == ENTRY_ID);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          prp_pend_state[entry]    <= CSH_PRP_PST_FREE;
          prp_pend_owner[entry]    <= 1'b0;
          prp_pend_host_err[entry] <= 1'b0;
        end else begin
          if (entry_alloc) begin
            prp_pend_state[entry]    <= CSH_PRP_PST_LOOK;
            prp_pend_owner[entry]    <= 1'b0;
            prp_pend_host_err[entry] <= 1'b0;
          end

          if (entry_take) begin
            prp_pend_state[entry] <= CSH_PRP_PST_BUSY;
          end

          if (entry_rep) begin
            prp_pend_state[entry] <= CSH_PRP_PST_LOOK;
          end

          if (entry_eng && prp_eng_out) begin
            prp_pend_state[entry] <= CSH_PRP_PST_FREE;
            prp_pend_owner[entry] <= 1'b0;
          end

          if (entry_eng && prp_eng_fill) begin
            prp_pend_state[entry] <= CSH_PRP_PST_FILL;
            prp_pend_owner[entry] <= 1'b0;
          end

          if (entry_eng && prp_eng_wait) begin
            prp_pend_state[entry] <= CSH_PRP_PST_WAIT;
            prp_pend_owner[entry] <= 1'b0;
          end

          if (prp_pend_wake[entry]) begin
            prp_pend_state[entry] <= CSH_PRP_PST_LOOK;
          end

          // A withdrawn read leaves its entry as owner, so the entries that
          // wait on it are woken when it leaves
          if (entry_drop) begin
            prp_pend_state[entry] <= CSH_PRP_PST_LOOK;
            prp_pend_owner[entry] <= 1'b1;
          end

          if (entry_land && prp_land_err_s1) begin
            prp_pend_host_err[entry] <= 1'b1;
          end

          // The owner flag keeps other fills of this context away until the
          // entry has passed the decision stage once more, so the window it
          // paid for is read before anyone else can evict it
          if (entry_land && prp_land_last_s1) begin
            prp_pend_state[entry] <= CSH_PRP_PST_LOOK;
            prp_pend_owner[entry] <= 1'b1;
          end
        end
      end

      // Chunk fields
      always @(posedge clk) begin
        if (entry_alloc) begin
          prp_pend_ctx[entry]      <= cmd_chunk_ctx;
          prp_pend_chunk[entry]    <= cmd_chunk_chunk;
          prp_pend_dir[entry]      <= cmd_chunk_dir;
          prp_pend_buf_addr[entry] <= cmd_chunk_buf_addr;
          prp_pend_nbytes[entry]   <= cmd_chunk_nbytes;
          prp_pend_total[entry]    <= cmd_chunk_total_len;
          prp_pend_fw[entry]       <= cmd_chunk_fw;
          prp_pend_skip[entry]     <= cmd_chunk_skip;
        end

        if (entry_eng && prp_eng_fill) begin
          prp_pend_tag[entry] <= prp_eng_fill_tag;
        end
      end
    end
  endgenerate

endmodule
