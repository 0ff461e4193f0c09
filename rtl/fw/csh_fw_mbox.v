// ============================================================================
// csh_fw_mbox.v
// Mailbox of firmware-held submission entries
// ============================================================================

module csh_fw_mbox (
  clk,
  rst_n,
  fw_bus_acc,
  fw_bus_write,
  fw_bus_addr,
  fw_bus_wdata,
  fw_bus_wr,
  fw_mbox_hold,
  fw_mbox_rdata,
  fw_mbox_nonempty,
  fw_mbox_held,
  prp_mbox_valid,
  prp_mbox_ready,
  prp_mbox_ctx,
  prp_mbox_sqid,
  prp_mbox_seq,
  prp_mbox_sqe
);

  `include "csh_params.vh"
  `include "csh_apb_map.vh"
  `include "csh_ram_shapes.vh"
  `include "csh_fw_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire fw_bus_acc;
  input wire fw_bus_write;
  input wire [CSH_APB_AW-1:2] fw_bus_addr;
  input wire [CSH_REG_W-1:0] fw_bus_wdata;
  input wire fw_bus_wr;
  output wire fw_mbox_hold;
  output wire [CSH_REG_W-1:0] fw_mbox_rdata;
  output wire fw_mbox_nonempty;
  output wire fw_mbox_held;

  input wire prp_mbox_valid;
  output wire prp_mbox_ready;
  input wire [CSH_CTX_W-1:0] prp_mbox_ctx;
  input wire [CSH_QID_W-1:0] prp_mbox_sqid;
  input wire [CSH_SEQ_W-1:0] prp_mbox_seq;
  input wire [CSH_SQE_W-1:0] prp_mbox_sqe;

  localparam WORD_W = CSH_APB_AW - 2;
  localparam ROW_W = CSH_FW_MBOX_ROW_W;
  localparam DW_SEL_W = 3;

  localparam [CSH_FW_MBOX_CNT_W-1:0] COUNT_FULL = CSH_FW_MBOX_DEPTH;

  // ----------------------------------------------------------------------------
  // Address decode
  // ----------------------------------------------------------------------------
  wire [WORD_W-1:0] fw_mbox_word = fw_bus_addr[CSH_APB_AW-1:2];

  wire fw_mbox_hit_count = (fw_mbox_word == CSH_APB_MBOX_COUNT[CSH_APB_AW-1:2]);
  wire fw_mbox_hit_info = (fw_mbox_word == CSH_APB_MBOX_INFO[CSH_APB_AW-1:2]);
  wire fw_mbox_hit_pop = (fw_mbox_word == CSH_APB_MBOX_POP[CSH_APB_AW-1:2]);
  wire fw_mbox_hit_sqe = (fw_bus_addr[CSH_APB_AW-1:6] == CSH_APB_MBOX_SQE[CSH_APB_AW-1:6]);

  wire [3:0] fw_mbox_sqe_dw = fw_bus_addr[5:2];

  // ----------------------------------------------------------------------------
  // Occupancy
  // ----------------------------------------------------------------------------
  reg [CSH_FW_MBOX_PTR_W-1:0] fw_mbox_head_q;
  reg [CSH_FW_MBOX_PTR_W-1:0] fw_mbox_tail_q;
  reg [CSH_FW_MBOX_CNT_W-1:0] fw_mbox_count_q;
  reg [CSH_FW_MBWR_W-1:0] fw_mbox_wr_state_q;
  reg [CSH_FW_RD_W-1:0] fw_mbox_rd_state_q;

  wire fw_mbox_empty = (fw_mbox_count_q == {CSH_FW_MBOX_CNT_W{1'b0}});
  wire fw_mbox_full = (fw_mbox_count_q == COUNT_FULL);

  wire fw_mbox_push = (fw_mbox_wr_state_q == CSH_FW_MBWR_TAG);
  wire fw_mbox_pop = fw_bus_wr && fw_mbox_hit_pop && fw_bus_wdata[CSH_APB_MBOX_POP_LSB] && !fw_mbox_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_mbox_head_q  <= {CSH_FW_MBOX_PTR_W{1'b0}};
      fw_mbox_tail_q  <= {CSH_FW_MBOX_PTR_W{1'b0}};
      fw_mbox_count_q <= {CSH_FW_MBOX_CNT_W{1'b0}};
    end else begin
      if (fw_mbox_push) begin
        fw_mbox_tail_q <= fw_mbox_tail_q + 1'b1;
      end

      if (fw_mbox_pop) begin
        fw_mbox_head_q <= fw_mbox_head_q + 1'b1;
      end

      if (fw_mbox_push && !fw_mbox_pop) begin
        fw_mbox_count_q <= fw_mbox_count_q + 1'b1;
      end else if (fw_mbox_pop && !fw_mbox_push) begin
        fw_mbox_count_q <= fw_mbox_count_q - 1'b1;
      end
    end
  end

  assign fw_mbox_nonempty = !fw_mbox_empty;
  assign fw_mbox_held     = !fw_mbox_empty || (fw_mbox_wr_state_q != CSH_FW_MBWR_IDLE);

  // ----------------------------------------------------------------------------
  // Port arbitration
  // ----------------------------------------------------------------------------
  // A firmware read takes the port ahead of a new entry. An entry already
  // started owns the port for its three rows, so a read waits at most two
  // cycles.
  wire fw_mbox_rd_want = fw_bus_acc && !fw_bus_write && (fw_mbox_hit_info || fw_mbox_hit_sqe) && !fw_mbox_empty;
  wire fw_mbox_wr_idle = (fw_mbox_wr_state_q == CSH_FW_MBWR_IDLE);
  wire fw_mbox_rd_go = fw_mbox_rd_want && (fw_mbox_rd_state_q == CSH_FW_RD_IDLE) && fw_mbox_wr_idle;
  wire fw_mbox_wr_go = fw_mbox_wr_idle && prp_mbox_valid && !fw_mbox_full && !fw_mbox_rd_want;

  // ----------------------------------------------------------------------------
  // Entry write, three rows
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_mbox_wr_state_q <= CSH_FW_MBWR_IDLE;
    end else begin
      case (fw_mbox_wr_state_q)
        CSH_FW_MBWR_IDLE: begin
          if (fw_mbox_wr_go) begin
            fw_mbox_wr_state_q <= CSH_FW_MBWR_HI;
          end
        end

        CSH_FW_MBWR_HI: begin
          fw_mbox_wr_state_q <= CSH_FW_MBWR_TAG;
        end

        CSH_FW_MBWR_TAG: begin
          fw_mbox_wr_state_q <= CSH_FW_MBWR_IDLE;
        end

        default: begin
          fw_mbox_wr_state_q <= CSH_FW_MBWR_IDLE;
        end
      endcase
    end
  end

  // The entry is taken in the cycle of its last row, so the payload is held
  // by the sender for all three writes.
  assign prp_mbox_ready = fw_mbox_push;

  reg [ROW_W-1:0] fw_mbox_tag_row;

  always @(*) begin
    fw_mbox_tag_row                                   = {ROW_W{1'b0}};
    fw_mbox_tag_row[CSH_APB_MBOX_CTX_LSB+:CSH_CTX_W]  = prp_mbox_ctx;
    fw_mbox_tag_row[CSH_APB_MBOX_SQID_LSB+:CSH_QID_W] = prp_mbox_sqid;
    fw_mbox_tag_row[CSH_APB_MBOX_SEQ_LSB+:CSH_SEQ_W]  = prp_mbox_seq;
  end

  // ----------------------------------------------------------------------------
  // Mailbox RAM
  // ----------------------------------------------------------------------------
  reg                         fw_mbox_ram_we;
  reg [CSH_FW_MBOX_SUB_W-1:0] fw_mbox_ram_sub;
  reg [            ROW_W-1:0] fw_mbox_ram_wdata;

  always @(*) begin
    fw_mbox_ram_we    = 1'b1;
    fw_mbox_ram_sub   = CSH_FW_MBOX_SUB_LO;
    fw_mbox_ram_wdata = prp_mbox_sqe[ROW_W-1:0];
    case (fw_mbox_wr_state_q)
      CSH_FW_MBWR_HI: begin
        fw_mbox_ram_sub   = CSH_FW_MBOX_SUB_HI;
        fw_mbox_ram_wdata = prp_mbox_sqe[CSH_SQE_W-1:ROW_W];
      end
      CSH_FW_MBWR_TAG: begin
        fw_mbox_ram_sub   = CSH_FW_MBOX_SUB_TAG;
        fw_mbox_ram_wdata = fw_mbox_tag_row;
      end
      default: begin
        if (!fw_mbox_wr_go) begin
          fw_mbox_ram_we = 1'b0;
          if (fw_mbox_hit_info) begin
            fw_mbox_ram_sub = CSH_FW_MBOX_SUB_TAG;
          end else begin
            fw_mbox_ram_sub = {1'b0, fw_mbox_sqe_dw[3]};
          end
        end
      end
    endcase
  end

  wire                          fw_mbox_ram_ce = fw_mbox_rd_go || fw_mbox_wr_go || !fw_mbox_wr_idle;
  wire [ CSH_FW_MBOX_PTR_W-1:0] fw_mbox_ram_slot = fw_mbox_ram_we ? fw_mbox_tail_q : fw_mbox_head_q;
  wire [CSH_FW_MBOX_ROW_AW-1:0] fw_mbox_ram_addr = {fw_mbox_ram_slot, fw_mbox_ram_sub};
  wire [             ROW_W-1:0] fw_mbox_ram_rdata;

  csh_ram_sp #(
    .DEPTH(CSH_FW_MBOX_ROWS),
    .WIDTH(ROW_W),
    .SHAPE(CSH_SHAPE_RAM7_64X256)
  ) u_mbox_ram (
    .clk      (clk),
    .ram_ce   (fw_mbox_ram_ce),
    .ram_we   (fw_mbox_ram_we),
    .ram_addr (fw_mbox_ram_addr),
    .ram_wdata(fw_mbox_ram_wdata),
    .ram_rdata(fw_mbox_ram_rdata)
  );

  // ----------------------------------------------------------------------------
  // Firmware read
  // ----------------------------------------------------------------------------
  reg [ DW_SEL_W-1:0] fw_mbox_rd_dw_q;
  reg [CSH_REG_W-1:0] fw_mbox_rd_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_mbox_rd_state_q <= CSH_FW_RD_IDLE;
      fw_mbox_rd_dw_q    <= {DW_SEL_W{1'b0}};
      fw_mbox_rd_data_q  <= {CSH_REG_W{1'b0}};
    end else begin
      case (fw_mbox_rd_state_q)
        CSH_FW_RD_IDLE: begin
          if (fw_mbox_rd_go) begin
            fw_mbox_rd_dw_q    <= fw_mbox_hit_info ? {DW_SEL_W{1'b0}} : fw_mbox_sqe_dw[DW_SEL_W-1:0];
            fw_mbox_rd_state_q <= CSH_FW_RD_DATA;
          end
        end

        CSH_FW_RD_DATA: begin
          fw_mbox_rd_data_q  <= fw_mbox_ram_rdata[fw_mbox_rd_dw_q*CSH_REG_W+:CSH_REG_W];
          fw_mbox_rd_state_q <= CSH_FW_RD_DONE;
        end

        CSH_FW_RD_DONE: begin
          fw_mbox_rd_state_q <= CSH_FW_RD_IDLE;
        end

        default: begin
          fw_mbox_rd_state_q <= CSH_FW_RD_IDLE;
        end
      endcase
    end
  end

  assign fw_mbox_hold = fw_mbox_rd_want && (fw_mbox_rd_state_q != CSH_FW_RD_DONE);

  // ----------------------------------------------------------------------------
  // Read data
  // ----------------------------------------------------------------------------
  reg [CSH_REG_W-1:0] fw_mbox_rdata_c;

  always @(*) begin
    fw_mbox_rdata_c = {CSH_REG_W{1'b0}};
    if (fw_mbox_hit_count) begin
      fw_mbox_rdata_c[CSH_APB_MBOX_COUNT_LSB+:CSH_FW_MBOX_CNT_W] = fw_mbox_count_q;
    end
    if ((fw_mbox_hit_info || fw_mbox_hit_sqe) && (fw_mbox_rd_state_q == CSH_FW_RD_DONE)) begin
      fw_mbox_rdata_c = fw_mbox_rd_data_q;
    end
  end

  assign fw_mbox_rdata = fw_mbox_rdata_c;

endmodule
