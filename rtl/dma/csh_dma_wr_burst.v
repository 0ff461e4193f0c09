// ============================================================================
// csh_dma_wr_burst.v
// Segment to aligned-block burst splitter
// ============================================================================

module csh_dma_wr_burst (
  clk,
  rst_n,
  seg_valid,
  seg_ready,
  seg_addr,
  seg_cnt_m1,
  seg_end,
  seg_tag,
  cand_valid,
  cand_ready,
  cand_addr,
  cand_len,
  cand_last,
  cand_first,
  cand_tag
);

  // Units are bytes (UNIT_LSB = 5) or beats (UNIT_LSB = 0); a burst never
  // leaves its 2^BLOCK_W unit block, and only address bits below PAGE_W step.
  parameter ADDR_W = 64;
  parameter CNT_W = 13;
  parameter BLOCK_W = 9;
  parameter UNIT_LSB = 5;
  parameter PAGE_W = 12;
  parameter TAG_W = 4;

  localparam LEN_W = BLOCK_W - UNIT_LSB;
  localparam ROOM_W = BLOCK_W + 1;

  localparam [ROOM_W-1:0] ROOM_BLOCK = {1'b1, {BLOCK_W{1'b0}}};

  input wire clk;
  input wire rst_n;

  input wire seg_valid;
  output wire seg_ready;
  input wire [ADDR_W-1:0] seg_addr;
  input wire [CNT_W-1:0] seg_cnt_m1;
  input wire [LEN_W-1:0] seg_end;
  input wire [TAG_W-1:0] seg_tag;

  output wire cand_valid;
  input wire cand_ready;
  output wire [ADDR_W-1:0] cand_addr;
  output wire [LEN_W-1:0] cand_len;
  output wire cand_last;
  output wire cand_first;
  output wire [TAG_W-1:0] cand_tag;

  // ----------------------------------------------------------------------------
  // Segment state
  // ----------------------------------------------------------------------------
  reg               burst_active_q;
  reg               burst_first_q;
  reg  [ADDR_W-1:0] burst_addr_q;
  reg  [ CNT_W-1:0] burst_rem_q;
  reg  [ROOM_W-1:0] burst_room_q;
  reg  [ LEN_W-1:0] burst_end_q;
  reg  [ TAG_W-1:0] burst_tag_q;

  wire [ CNT_W-1:0] burst_room_ext = {{(CNT_W - ROOM_W) {1'b0}}, burst_room_q};
  wire              burst_is_last = burst_rem_q < burst_room_ext;
  wire [ LEN_W-1:0] burst_stop = burst_is_last ? burst_end_q : {LEN_W{1'b1}};
  wire              burst_take = burst_active_q && cand_ready;
  wire              burst_load = seg_valid && seg_ready;
  wire [ADDR_W-1:0] burst_addr_next;

  assign seg_ready  = !burst_active_q || (cand_ready && burst_is_last);
  assign cand_valid = burst_active_q;
  assign cand_addr  = burst_addr_q;
  assign cand_len   = burst_stop - burst_addr_q[BLOCK_W-1:UNIT_LSB];
  assign cand_last  = burst_is_last;
  assign cand_first = burst_first_q;
  assign cand_tag   = burst_tag_q;

  // ----------------------------------------------------------------------------
  // Next block address
  // ----------------------------------------------------------------------------
  // The segment stays inside one page, so only the block number within the
  // page is incremented.
  generate
    if (PAGE_W < ADDR_W) begin : g_page
      assign burst_addr_next = {burst_addr_q[ADDR_W-1:PAGE_W], burst_addr_q[PAGE_W-1:BLOCK_W] + 1'b1, {BLOCK_W{1'b0}}};
    end else begin : g_full
      assign burst_addr_next = {burst_addr_q[ADDR_W-1:BLOCK_W] + 1'b1, {BLOCK_W{1'b0}}};
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Control
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_active_q <= 1'b0;
    end else if (burst_load) begin
      burst_active_q <= 1'b1;
    end else if (burst_take && burst_is_last) begin
      burst_active_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_first_q <= 1'b0;
    end else if (burst_load) begin
      burst_first_q <= 1'b1;
    end else if (burst_take) begin
      burst_first_q <= 1'b0;
    end
  end

  // ----------------------------------------------------------------------------
  // Address and remaining count
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_addr_q <= {ADDR_W{1'b0}};
      burst_rem_q  <= {CNT_W{1'b0}};
      burst_room_q <= ROOM_BLOCK;
      burst_end_q  <= {LEN_W{1'b0}};
      burst_tag_q  <= {TAG_W{1'b0}};
    end else if (burst_load) begin
      burst_addr_q <= seg_addr;
      burst_rem_q  <= seg_cnt_m1;
      burst_room_q <= ROOM_BLOCK - {1'b0, seg_addr[BLOCK_W-1:0]};
      burst_end_q  <= seg_end;
      burst_tag_q  <= seg_tag;
    end else if (burst_take) begin
      burst_addr_q <= burst_addr_next;
      burst_rem_q  <= burst_rem_q - burst_room_ext;
      burst_room_q <= ROOM_BLOCK;
    end
  end

endmodule
