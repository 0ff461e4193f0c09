// ============================================================================
// csh_dma_rd_props.sv
// Host read tag bound properties
// ============================================================================

module csh_dma_rd_props #(
    parameter int NUM_TAGS  = 32,
    parameter int DATA_TAGS = 28,
    parameter int TAG_W     = 5,
    parameter int COUNT_W   = 6
) (
    input logic                clk,
    input logic                rst_n,
    input logic                arvalid,
    input logic                arready,
    input logic [TAG_W-1:0]    arid,
    input logic                free_valid,
    input logic [TAG_W-1:0]    free_tag,
    input logic [NUM_TAGS-1:0] tag_busy,
    input logic [NUM_TAGS-1:0] tag_data,
    input logic [COUNT_W-1:0]  data_count
);

  // ----------------------------------------------------------------------------
  // Reads on the host AR channel
  // ----------------------------------------------------------------------------
  logic [NUM_TAGS-1:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (arvalid && arready && (arid == TAG_W'(t))) begin
          open_q[t] <= 1'b1;
        end else if (free_valid && (free_tag == TAG_W'(t))) begin
          open_q[t] <= 1'b0;
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Tag release by the landing logic
  // ----------------------------------------------------------------------------
  // Assumed by the tag proof, asserted wherever csh_dma_rd_land is present
  m_free_open :
  assume property (@(posedge clk) !rst_n || !free_valid || open_q[free_tag]);

  // ----------------------------------------------------------------------------
  // Outstanding reads
  // ----------------------------------------------------------------------------
  // One outstanding read per ARID, so at most NUM_TAGS in flight
  a_ar_id_free :
  assert property (@(posedge clk) !rst_n || !arvalid || !open_q[arid]);

  a_ar_busy :
  assert property (@(posedge clk) !rst_n || !arvalid || tag_busy[arid]);

  a_open_busy :
  assert property (@(posedge clk) !rst_n || ((open_q & ~tag_busy) == '0));

  a_data_bound :
  assert property (@(posedge clk) !rst_n || ($countones(tag_data & tag_busy) <= DATA_TAGS));

  a_data_busy :
  assert property (@(posedge clk) !rst_n || ((tag_data & ~tag_busy) == '0));

  a_count_exact :
  assert property (@(posedge clk) !rst_n || (32'(data_count) == $countones(tag_data)));

endmodule
