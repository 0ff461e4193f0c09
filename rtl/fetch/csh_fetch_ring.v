// ============================================================================
// csh_fetch_ring.v
// SQE staging ring
// ============================================================================

module csh_fetch_ring (
  clk,
  rst_n,
  ring_rsv_valid,
  ring_rsv_n,
  ring_rsv_sqid,
  ring_rsv_ptr,
  ring_rsv_slot,
  ring_free,
  ring_empty,
  dma_fetch_rsp_valid,
  dma_rsp_cookie,
  dma_rsp_beat,
  dma_rsp_data,
  dma_rsp_err,
  fetch_cmd_valid,
  fetch_cmd_ready,
  fetch_cmd_sqe,
  fetch_cmd_sqid,
  fetch_cmd_seq,
  fetch_cmd_slot,
  fetch_seq_next,
  ring_drop_ready,
  ring_drop_valid,
  ring_drop_sqid
);

  `include "csh_params.vh"
  `include "csh_msg.vh"
  `include "csh_ram_shapes.vh"
  `include "csh_fetch_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ring_rsv_valid;
  input wire [CSH_FETCH_N_W-1:0] ring_rsv_n;
  input wire [CSH_QID_W-1:0] ring_rsv_sqid;
  input wire [CSH_QPTR_W-1:0] ring_rsv_ptr;
  output wire [CSH_SQE_SLOT_W-1:0] ring_rsv_slot;
  output wire [CSH_FETCH_RING_PTR_W-1:0] ring_free;
  output wire ring_empty;
  input wire dma_fetch_rsp_valid;
  input wire [CSH_COOKIE_W-1:0] dma_rsp_cookie;
  input wire [CSH_BEAT_IDX_W-1:0] dma_rsp_beat;
  input wire [CSH_HDATA_W-1:0] dma_rsp_data;
  input wire dma_rsp_err;
  output wire fetch_cmd_valid;
  input wire fetch_cmd_ready;
  output wire [CSH_SQE_W-1:0] fetch_cmd_sqe;
  output wire [CSH_QID_W-1:0] fetch_cmd_sqid;
  output wire [CSH_SEQ_W-1:0] fetch_cmd_seq;
  output wire [CSH_QPTR_W-1:0] fetch_cmd_slot;
  output wire [CSH_SEQ_W-1:0] fetch_seq_next;
  input wire ring_drop_ready;
  output wire ring_drop_valid;
  output wire [CSH_QID_W-1:0] ring_drop_sqid;

  localparam [1:0] RING_IDLE = 2'd0;
  localparam [1:0] RING_LOW_WAIT = 2'd1;
  localparam [1:0] RING_HIGH_ISSUE = 2'd2;
  localparam [1:0] RING_HIGH_WAIT = 2'd3;

  // ----------------------------------------------------------------------------
  // Slot state
  // ----------------------------------------------------------------------------
  reg  [                 CSH_SQE_SLOTS-1:0] ring_rsv_q;
  reg  [                 CSH_SQE_SLOTS-1:0] ring_low_q;
  reg  [                 CSH_SQE_SLOTS-1:0] ring_high_q;
  reg  [                 CSH_SQE_SLOTS-1:0] ring_err_q;
  reg  [       CSH_SQE_SLOTS*CSH_QID_W-1:0] ring_sqid_q;
  reg  [CSH_SQE_SLOTS*CSH_FETCH_DIST_W-1:0] ring_dist_q;
  reg  [          CSH_FETCH_RING_PTR_W-1:0] ring_head_q;
  reg  [          CSH_FETCH_RING_PTR_W-1:0] ring_tail_q;

  wire [                CSH_SQE_SLOT_W-1:0] ring_head_slot = ring_head_q[CSH_SQE_SLOT_W-1:0];
  wire [          CSH_FETCH_RING_PTR_W-1:0] ring_used = ring_tail_q - ring_head_q;

  assign ring_rsv_slot = ring_tail_q[CSH_SQE_SLOT_W-1:0];
  assign ring_free     = CSH_SQE_SLOTS[CSH_FETCH_RING_PTR_W-1:0] - ring_used;
  assign ring_empty    = (ring_used == {CSH_FETCH_RING_PTR_W{1'b0}});

  // ----------------------------------------------------------------------------
  // Landing
  // ----------------------------------------------------------------------------
  wire [CSH_SQE_SLOT_W-1:0] ring_land_slot = dma_rsp_cookie[CSH_SQE_SLOT_W-1:0] +
                                             {1'b0, dma_rsp_beat[CSH_BEAT_IDX_W-1:1]};
  wire ring_land_half = dma_rsp_beat[0];

  // ----------------------------------------------------------------------------
  // Consumption
  // ----------------------------------------------------------------------------
  reg [1:0] ring_state_q;
  reg [CSH_HDATA_W-1:0] ring_low_data_q;
  reg ring_out_valid_q;
  reg [CSH_SQE_W-1:0] ring_out_sqe_q;
  reg [CSH_QID_W-1:0] ring_out_sqid_q;
  reg [CSH_QPTR_W-1:0] ring_out_slot_q;
  reg [CSH_SEQ_W-1:0] ring_out_seq_q;
  reg [CSH_SEQ_W-1:0] ring_seq_q;

  wire [CSH_QID_W-1:0] ring_head_sqid = ring_sqid_q[ring_head_slot*CSH_QID_W+:CSH_QID_W];
  wire ring_head_ready = ring_rsv_q[ring_head_slot] && ring_low_q[ring_head_slot] && ring_high_q[ring_head_slot];
  wire ring_head_err = ring_err_q[ring_head_slot];
  wire [CSH_FETCH_DIST_W-1:0] ring_head_dist = ring_dist_q[ring_head_slot*CSH_FETCH_DIST_W+:CSH_FETCH_DIST_W];

  // A drop shares the count pipeline with frees and waits for a cycle without one
  wire ring_drop = (ring_state_q == RING_IDLE) && ring_head_ready && ring_head_err && ring_drop_ready;
  wire ring_start = (ring_state_q == RING_IDLE) && ring_head_ready && !ring_head_err &&
                    !ring_out_valid_q && !dma_fetch_rsp_valid;
  wire ring_high_rd = ((ring_state_q == RING_LOW_WAIT) || (ring_state_q == RING_HIGH_ISSUE)) && !dma_fetch_rsp_valid;
  wire ring_leave = (ring_state_q == RING_HIGH_WAIT);
  wire ring_pop = ring_drop || ring_leave;

  // ----------------------------------------------------------------------------
  // Staging RAM
  // ----------------------------------------------------------------------------
  wire ring_ram_ce = dma_fetch_rsp_valid || ring_start || ring_high_rd;
  wire ring_ram_we = dma_fetch_rsp_valid;
  wire [CSH_FETCH_ROW_ADDR_W-1:0] ring_ram_addr = dma_fetch_rsp_valid ? {ring_land_slot, ring_land_half} :
                                              ring_start ? {ring_head_slot, 1'b0} :
                                              {ring_head_slot, 1'b1};
  wire [CSH_HDATA_W-1:0] ring_ram_rdata;

  csh_ram_sp #(
    .DEPTH(CSH_FETCH_RING_ROWS),
    .WIDTH(CSH_HDATA_W),
    .SHAPE(CSH_SHAPE_RAM7_64X256)
  ) u_ring_ram (
    .clk      (clk),
    .ram_ce   (ring_ram_ce),
    .ram_we   (ring_ram_we),
    .ram_addr (ring_ram_addr),
    .ram_wdata(dma_rsp_data),
    .ram_rdata(ring_ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_state_q <= RING_IDLE;
    end else begin
      case (ring_state_q)
        RING_IDLE: begin
          if (ring_start) begin
            ring_state_q <= RING_LOW_WAIT;
          end
        end
        RING_LOW_WAIT: begin
          ring_state_q <= ring_high_rd ? RING_HIGH_WAIT : RING_HIGH_ISSUE;
        end
        RING_HIGH_ISSUE: begin
          if (ring_high_rd) begin
            ring_state_q <= RING_HIGH_WAIT;
          end
        end
        default: begin
          ring_state_q <= RING_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (ring_state_q == RING_LOW_WAIT) begin
      ring_low_data_q <= ring_ram_rdata;
    end
  end

  // ----------------------------------------------------------------------------
  // SQ slot table
  // ----------------------------------------------------------------------------
  // One row per read, kept at the ring slot of its last entry, holds the SQ
  // slot of that entry. Each entry keeps its distance to the last one. The row
  // is written again only once the ring has passed that slot, so every entry of
  // the read still finds it.
  wire [CSH_SQE_SLOT_W-1:0] ring_last_slot = ring_rsv_slot +
                                             {{(CSH_SQE_SLOT_W-CSH_FETCH_N_W){1'b0}}, ring_rsv_n} - 1'b1;
  wire [CSH_QPTR_W-1:0] ring_last_ptr = ring_rsv_ptr + {{(CSH_QPTR_W - CSH_FETCH_N_W) {1'b0}}, ring_rsv_n} - 1'b1;
  wire [CSH_SQE_SLOT_W-1:0] ring_table_raddr = ring_head_slot +
                                               {{(CSH_SQE_SLOT_W-CSH_FETCH_DIST_W){1'b0}}, ring_head_dist};
  wire [CSH_QPTR_W-1:0] ring_table_rdata;

  csh_ram_1r1w #(
    .DEPTH(CSH_SQE_SLOTS),
    .WIDTH(CSH_QPTR_W),
    .SHAPE(CSH_SHAPE_RF_32X46)
  ) u_slot_table (
    .clk      (clk),
    .ram_ren  (ring_start),
    .ram_raddr(ring_table_raddr),
    .ram_rdata(ring_table_rdata),
    .ram_wen  (ring_rsv_valid),
    .ram_waddr(ring_last_slot),
    .ram_wdata(ring_last_ptr),
    .ram_wmask({CSH_QPTR_W{1'b1}})
  );

  // ----------------------------------------------------------------------------
  // Output register
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_out_valid_q <= 1'b0;
      ring_out_sqid_q  <= {CSH_QID_W{1'b0}};
      ring_out_slot_q  <= {CSH_QPTR_W{1'b0}};
      ring_out_seq_q   <= {CSH_SEQ_W{1'b0}};
      ring_seq_q       <= {CSH_SEQ_W{1'b0}};
    end else begin
      if (ring_leave) begin
        ring_out_valid_q <= 1'b1;
        ring_out_sqid_q  <= ring_head_sqid;
        ring_out_slot_q  <= ring_table_rdata - {{(CSH_QPTR_W - CSH_FETCH_DIST_W) {1'b0}}, ring_head_dist};
        ring_out_seq_q   <= ring_seq_q;
        ring_seq_q       <= ring_seq_q + 1'b1;
      end else if (fetch_cmd_ready) begin
        ring_out_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ring_leave) begin
      ring_out_sqe_q <= {ring_ram_rdata, ring_low_data_q};
    end
  end

  assign fetch_cmd_valid = ring_out_valid_q;
  assign fetch_cmd_sqe   = ring_out_sqe_q;
  assign fetch_cmd_sqid  = ring_out_sqid_q;
  assign fetch_cmd_seq   = ring_out_seq_q;
  assign fetch_cmd_slot  = ring_out_slot_q;
  assign fetch_seq_next  = ring_seq_q;

  assign ring_drop_valid = ring_drop;
  assign ring_drop_sqid  = ring_head_sqid;

  // ----------------------------------------------------------------------------
  // Slot bookkeeping
  // ----------------------------------------------------------------------------
  integer                                    slot_index;
  integer                                    fill_index;
  reg     [CSH_FETCH_MAX*CSH_SQE_SLOT_W-1:0] ring_fill_slots;

  // Slot numbers wrap at the ring size, so each is formed at slot width
  always @(*) begin
    for (fill_index = 0; fill_index < CSH_FETCH_MAX; fill_index = fill_index + 1) begin
      ring_fill_slots[fill_index*CSH_SQE_SLOT_W+:CSH_SQE_SLOT_W] = ring_rsv_slot + fill_index[CSH_SQE_SLOT_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_rsv_q  <= {CSH_SQE_SLOTS{1'b0}};
      ring_low_q  <= {CSH_SQE_SLOTS{1'b0}};
      ring_high_q <= {CSH_SQE_SLOTS{1'b0}};
      ring_err_q  <= {CSH_SQE_SLOTS{1'b0}};
      ring_sqid_q <= {(CSH_SQE_SLOTS * CSH_QID_W) {1'b0}};
      ring_dist_q <= {(CSH_SQE_SLOTS * CSH_FETCH_DIST_W) {1'b0}};
      ring_head_q <= {CSH_FETCH_RING_PTR_W{1'b0}};
      ring_tail_q <= {CSH_FETCH_RING_PTR_W{1'b0}};
    end else begin
      if (ring_pop) begin
        ring_rsv_q[ring_head_slot]  <= 1'b0;
        ring_low_q[ring_head_slot]  <= 1'b0;
        ring_high_q[ring_head_slot] <= 1'b0;
        ring_err_q[ring_head_slot]  <= 1'b0;
        ring_head_q                 <= ring_head_q + 1'b1;
      end

      if (dma_fetch_rsp_valid) begin
        if (ring_land_half) begin
          ring_high_q[ring_land_slot] <= 1'b1;
        end else begin
          ring_low_q[ring_land_slot] <= 1'b1;
        end
        if (dma_rsp_err) begin
          ring_err_q[ring_land_slot] <= 1'b1;
        end
      end

      if (ring_rsv_valid) begin
        for (slot_index = 0; slot_index < CSH_FETCH_MAX; slot_index = slot_index + 1) begin
          if (slot_index[CSH_FETCH_N_W-1:0] < ring_rsv_n) begin
            ring_rsv_q[ring_fill_slots[slot_index*CSH_SQE_SLOT_W+:CSH_SQE_SLOT_W]] <= 1'b1;
            ring_dist_q[ring_fill_slots[slot_index*CSH_SQE_SLOT_W +: CSH_SQE_SLOT_W]*CSH_FETCH_DIST_W +:
                        CSH_FETCH_DIST_W] <= ring_rsv_n[CSH_FETCH_DIST_W-1:0] - 1'b1 -
                                             slot_index[CSH_FETCH_DIST_W-1:0];
            ring_sqid_q[ring_fill_slots[slot_index*CSH_SQE_SLOT_W +: CSH_SQE_SLOT_W]*CSH_QID_W +: CSH_QID_W] <=
                ring_rsv_sqid;
          end
        end
        ring_tail_q <= ring_tail_q + {{(CSH_FETCH_RING_PTR_W - CSH_FETCH_N_W) {1'b0}}, ring_rsv_n};
      end
    end
  end

endmodule
