// ============================================================================
// csh_cmd_freelist_props.sv
// Context free list ownership properties
// ============================================================================

module csh_cmd_freelist_props #(
    parameter int NUM_CTX  = 256,
    parameter int CTX_W    = 8,
    parameter int CTX_AW   = 8,
    parameter int COUNT_W  = 9,
    parameter int PF_DEPTH = 4,
    parameter int PF_CNT_W = 3,
    parameter int PF_PTR_W = 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic                free_valid,
    input logic [CTX_W-1:0]    free_ctx,
    input logic                pop,
    input logic                head_valid,
    input logic [CTX_W-1:0]    head_ctx,
    input logic                init_busy,
    input logic [CTX_AW-1:0]   init_index,
    input logic                init_done,
    input logic [CTX_AW-1:0]   rd_ptr,
    input logic [CTX_AW-1:0]   wr_ptr,
    input logic [COUNT_W-1:0]  ram_count,
    input logic                land,
    input logic                ram_ce,
    input logic                ram_we,
    input logic [CTX_AW-1:0]   ram_addr,
    input logic [CTX_W-1:0]    ram_wdata,
    input logic [CTX_W-1:0]    ram_rdata,
    input logic                pf_push,
    input logic [CTX_W-1:0]    pf_data,
    input logic [PF_CNT_W-1:0] pf_count,
    input logic [PF_PTR_W-1:0] pf_rd_ptr,
    input logic [PF_PTR_W-1:0] pf_wr_ptr,
    input logic                pf_full,
    input logic                pf_nonempty,
    input logic [COUNT_W-1:0]  free_count
);

  localparam int IDX_W = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;

  // ----------------------------------------------------------------------------
  // Reference pool
  // ----------------------------------------------------------------------------
  // A context is in the pool from reset until it is popped, and again from
  // its free until the next pop.
  logic [NUM_CTX-1:0] pool_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_q <= '1;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (pop && (head_ctx == CTX_W'(c))) begin
          pool_q[c] <= 1'b0;
        end else if (free_valid && (free_ctx == CTX_W'(c))) begin
          pool_q[c] <= 1'b1;
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Inputs from the parser and the completion engine
  // ----------------------------------------------------------------------------
  // Assumed by the free list proof. The parser pops only a valid head, and
  // a context is freed only while it is held.
  m_pop_head :
  assume property (@(posedge clk) !rst_n || !pop || head_valid);

  m_free_held :
  assume property (@(posedge clk) !rst_n || !free_valid ||
      ((32'(free_ctx) < NUM_CTX) && !pool_q[free_ctx[IDX_W-1:0]]));

  // ----------------------------------------------------------------------------
  // Exclusive allocation
  // ----------------------------------------------------------------------------
  a_pop_pool :
  assert property (@(posedge clk) !rst_n || !pop || ((32'(head_ctx) < NUM_CTX) && pool_q[head_ctx[IDX_W-1:0]]));

  // ----------------------------------------------------------------------------
  // Copies of the list RAM rows and prefetch slots
  // ----------------------------------------------------------------------------
  // Each copy holds what was last written, and a read returns it
  logic [NUM_CTX*CTX_W-1:0]  rows_q;
  logic [PF_DEPTH*CTX_W-1:0] slots_q;
  logic [CTX_AW-1:0]         read_addr_q;

  always_ff @(posedge clk) begin
    if (ram_ce && ram_we) begin
      rows_q[ram_addr*CTX_W+:CTX_W] <= ram_wdata;
    end
    if (ram_ce && !ram_we) begin
      read_addr_q <= ram_addr;
    end
    if (pf_push) begin
      slots_q[pf_wr_ptr*CTX_W+:CTX_W] <= pf_data;
    end
  end

  a_land_row :
  assert property (@(posedge clk) !rst_n || !land || (ram_rdata == rows_q[read_addr_q*CTX_W+:CTX_W]));

  a_head_slot :
  assert property (@(posedge clk) !rst_n || !head_valid || (head_ctx == slots_q[pf_rd_ptr*CTX_W+:CTX_W]));

  // ----------------------------------------------------------------------------
  // Ring and prefetch state
  // ----------------------------------------------------------------------------
  wire [31:0] ring_end  = 32'(rd_ptr) + 32'(ram_count);
  wire [31:0] ring_wrap = (ring_end >= NUM_CTX) ? ring_end - NUM_CTX : ring_end;
  wire [31:0] pf_end    = 32'(pf_rd_ptr) + 32'(pf_count);
  wire [31:0] pf_wrap   = (pf_end >= PF_DEPTH) ? pf_end - PF_DEPTH : pf_end;

  a_lemma_ring :
  assert property (@(posedge clk) !rst_n || init_busy ||
      ((32'(ram_count) <= NUM_CTX) && (32'(wr_ptr) == ring_wrap)));

  a_lemma_prefetch :
  assert property (@(posedge clk) !rst_n ||
      ((32'(pf_count) + 32'(land) <= PF_DEPTH) && (32'(pf_wr_ptr) == pf_wrap) &&
       (pf_full == (32'(pf_count) == PF_DEPTH)) && (pf_nonempty == (pf_count != '0)) &&
       (head_valid == pf_nonempty)));

  a_lemma_init :
  assert property (@(posedge clk) !rst_n || !init_busy ||
      ((pf_count == '0) && !land && (ram_count == '0) && (rd_ptr == '0) && (wr_ptr == '0) &&
       !init_done && (pool_q == '1)));

  logic init_rows_ok;

  always_comb begin
    init_rows_ok = 1'b1;
    for (int r = 0; r < NUM_CTX; r++) begin
      if ((r < 32'(init_index)) && (rows_q[r*CTX_W+:CTX_W] != CTX_W'(r))) begin
        init_rows_ok = 1'b0;
      end
    end
  end

  a_lemma_init_rows :
  assert property (@(posedge clk) !rst_n || !init_busy || init_rows_ok);

  // ----------------------------------------------------------------------------
  // Pool count
  // ----------------------------------------------------------------------------
  a_pool_count :
  assert property (@(posedge clk) !rst_n || init_busy || (32'(free_count) == $countones(pool_q)));

  // Every entry of the ring, the landing read and the prefetch names a context
  logic entries_ok;

  always_comb begin
    entries_ok = 1'b1;
    for (int k = 0; k < NUM_CTX; k++) begin
      if ((k < 32'(ram_count)) && (32'(rows_q[((32'(rd_ptr) + k) % NUM_CTX)*CTX_W+:CTX_W]) >= NUM_CTX)) begin
        entries_ok = 1'b0;
      end
    end
    for (int j = 0; j < PF_DEPTH; j++) begin
      if ((j < 32'(pf_count)) && (32'(slots_q[((32'(pf_rd_ptr) + j) % PF_DEPTH)*CTX_W+:CTX_W]) >= NUM_CTX)) begin
        entries_ok = 1'b0;
      end
    end
    if (land && (32'(ram_rdata) >= NUM_CTX)) begin
      entries_ok = 1'b0;
    end
  end

  a_lemma_entries :
  assert property (@(posedge clk) !rst_n || init_busy || entries_ok);

  // ----------------------------------------------------------------------------
  // Pool occupancy
  // ----------------------------------------------------------------------------
  // A context of the pool sits exactly once in the ring, the landing read or
  // the prefetch, and a held context sits nowhere. The check is quadratic in
  // the pool size, so it is built for pools of up to 16 contexts only.
  generate
    if (NUM_CTX <= 16) begin : g_occupancy
      logic [NUM_CTX-1:0] occupancy_ok;

      always_comb begin
        for (int c = 0; c < NUM_CTX; c++) begin
          int hits;
          hits = 0;
          for (int k = 0; k < NUM_CTX; k++) begin
            if ((k < 32'(ram_count)) && (rows_q[((32'(rd_ptr) + k) % NUM_CTX)*CTX_W+:CTX_W] == CTX_W'(c))) begin
              hits = hits + 1;
            end
          end
          for (int j = 0; j < PF_DEPTH; j++) begin
            if ((j < 32'(pf_count)) && (slots_q[((32'(pf_rd_ptr) + j) % PF_DEPTH)*CTX_W+:CTX_W] == CTX_W'(c))) begin
              hits = hits + 1;
            end
          end
          if (land && (ram_rdata == CTX_W'(c))) begin
            hits = hits + 1;
          end
          occupancy_ok[c] = (hits == (pool_q[c] ? 1 : 0));
        end
      end

      a_lemma_occupancy :
      assert property (@(posedge clk) !rst_n || init_busy || (occupancy_ok == '1));
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Reachability
  // ----------------------------------------------------------------------------
  c_pool_empty :
  cover property (@(posedge clk) rst_n && !init_busy && (pool_q == '0));

  c_bypass :
  cover property (@(posedge clk) rst_n && free_valid && pf_push && !land);

endmodule
