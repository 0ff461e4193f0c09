// ============================================================================
// csh_irq.v
// Interrupt unit
// ============================================================================
module csh_irq #(
  parameter NUM_QUEUES = 33,
  parameter NUM_CTX    = 256
) (
  clk,
  rst_n,
  msix_enable,
  msix_fn_mask,
  regs_msix_ready,
  irq_msix_rsp_valid,
  irq_msix_rsp_rdata,
  fw_msixrd_ready,
  irq_msixrd_valid,
  irq_msixrd_rdata,
  irq_qrd_valid,
  irq_qrd_qid,
  cpl_irq_ready,
  irq_token_valid,
  irq_token_vector,
  irq_lookup_valid,
  irq_lookup_send,
  irq_lookup_addr,
  irq_lookup_data,
  regs_msix_valid,
  regs_msix_write,
  regs_msix_addr,
  regs_msix_wdata,
  regs_msix_wstrb,
  fw_msixrd_valid,
  fw_msixrd_addr,
  irq_qrd_ready,
  qctx_irq_rd_valid,
  qctx_rd_row,
  qctx_evt_valid,
  qctx_evt_op,
  qctx_evt_qid,
  cpl_irq_valid,
  cpl_irq_cqid,
  cpl_cqe_valid,
  cpl_cqe_ready,
  irq_token_ready,
  dma_lookup_valid,
  dma_lookup_vector,
  fw_agg_tick
);

  `include "csh_params.vh"
  `include "csh_nvme_defs.vh"
  `include "csh_msg.vh"
  `include "csh_bar0_map.vh"
  `include "csh_ram_shapes.vh"
  `include "csh_irq_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire msix_enable;
  input wire msix_fn_mask;

  output wire regs_msix_ready;
  output wire irq_msix_rsp_valid;
  output wire [CSH_DW_W-1:0] irq_msix_rsp_rdata;
  output wire fw_msixrd_ready;
  output wire irq_msixrd_valid;
  output wire [CSH_DW_W-1:0] irq_msixrd_rdata;
  output wire irq_qrd_valid;
  output wire [CSH_QID_W-1:0] irq_qrd_qid;
  output wire cpl_irq_ready;
  output wire irq_token_valid;
  output wire [CSH_IV_W-1:0] irq_token_vector;
  output wire irq_lookup_valid;
  output wire irq_lookup_send;
  output wire [CSH_HADDR_W-1:0] irq_lookup_addr;
  output wire [CSH_DW_W-1:0] irq_lookup_data;

  input wire regs_msix_valid;
  input wire regs_msix_write;
  input wire [CSH_MSIX_AW-1:0] regs_msix_addr;
  input wire [CSH_DW_W-1:0] regs_msix_wdata;
  input wire [CSH_REG_W/8-1:0] regs_msix_wstrb;
  input wire fw_msixrd_valid;
  input wire [CSH_MSIX_AW-1:0] fw_msixrd_addr;
  input wire irq_qrd_ready;
  input wire qctx_irq_rd_valid;
  input wire [CSH_QROW_W-1:0] qctx_rd_row;
  input wire qctx_evt_valid;
  input wire [CSH_QOP_W-1:0] qctx_evt_op;
  input wire [CSH_QID_W-1:0] qctx_evt_qid;
  input wire cpl_irq_valid;
  input wire [CSH_QID_W-1:0] cpl_irq_cqid;
  input wire cpl_cqe_valid;
  input wire cpl_cqe_ready;
  input wire irq_token_ready;
  input wire dma_lookup_valid;
  input wire [CSH_IV_W-1:0] dma_lookup_vector;
  input wire [CSH_TICK_W-1:0] fw_agg_tick;

  localparam NUM_VEC = CSH_MSIX_VECTORS;

  localparam [CSH_IRQ_ENTRY_W-1:0] ENTRY_LIMIT = NUM_VEC;
  localparam [CSH_IV_W-1:0] VEC_LIMIT = NUM_VEC;

  // ----------------------------------------------------------------------------
  // Firmware window
  // ----------------------------------------------------------------------------
  // Firmware has no access to the table or the PBA, so the window never
  // accepts a read.
  assign fw_msixrd_ready  = 1'b0;
  assign irq_msixrd_valid = 1'b0;
  assign irq_msixrd_rdata = {CSH_DW_W{1'b0}};

  // ----------------------------------------------------------------------------
  // State
  // ----------------------------------------------------------------------------
  reg               irq_run_q;
  reg [NUM_VEC-1:0] irq_mask_q;
  reg [NUM_VEC-1:0] irq_pba_q;
  reg [NUM_VEC-1:0] irq_resend_q;
  reg               irq_fn_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_run_q <= 1'b0;
    end else begin
      irq_run_q <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // BAR0 access decode
  // ----------------------------------------------------------------------------
  // The table read port serves the lookup first, because its answer has a
  // fixed latency.
  assign regs_msix_ready = irq_run_q && !dma_lookup_valid;

  wire                       irq_acc_take = regs_msix_valid && regs_msix_ready;
  wire [CSH_IRQ_ENTRY_W-1:0] irq_acc_entry = regs_msix_addr[CSH_IRQ_ENTRY_LSB+:CSH_IRQ_ENTRY_W];
  wire [CSH_IRQ_DWSEL_W-1:0] irq_acc_dword = regs_msix_addr[CSH_IRQ_DWORD_LSB+:CSH_IRQ_DWSEL_W];
  wire                       irq_acc_pba = regs_msix_addr[CSH_IRQ_PBA_BIT];
  wire                       irq_acc_table = !irq_acc_pba && (irq_acc_entry < ENTRY_LIMIT);
  wire [       CSH_IV_W-1:0] irq_acc_vec = irq_acc_entry[CSH_IV_W-1:0];
  wire                       irq_acc_full = &regs_msix_wstrb;
  wire                       irq_acc_wr = irq_acc_take && regs_msix_write && irq_acc_full && irq_acc_table;
  wire                       irq_acc_rd = irq_acc_take && !regs_msix_write;
  wire                       irq_vctrl_wr = irq_acc_wr && (irq_acc_dword == CSH_IRQ_DWSEL_VCTRL);
  wire                       irq_entry_wr = irq_acc_wr && (irq_acc_dword != CSH_IRQ_DWSEL_VCTRL);

  // ----------------------------------------------------------------------------
  // MSI-X table
  // ----------------------------------------------------------------------------
  reg  [CSH_IRQ_TABLE_W-1:0] irq_tbl_wmask;
  wire [CSH_IRQ_TABLE_W-1:0] irq_tbl_wdata;
  wire [CSH_IRQ_TABLE_W-1:0] irq_tbl_rdata;
  wire [       CSH_DW_W-1:0] irq_wdata_lo = regs_msix_wdata & CSH_BAR0_MSIX_ADDR_LO_WMASK;

  assign irq_tbl_wdata = {regs_msix_wdata, regs_msix_wdata, irq_wdata_lo};

  always @(*) begin
    irq_tbl_wmask = {CSH_IRQ_TABLE_W{1'b0}};
    case (irq_acc_dword)
      CSH_IRQ_DWSEL_LO:   irq_tbl_wmask[CSH_IRQ_TABLE_LO_LSB+:CSH_DW_W] = {CSH_DW_W{1'b1}};
      CSH_IRQ_DWSEL_HI:   irq_tbl_wmask[CSH_IRQ_TABLE_HI_LSB+:CSH_DW_W] = {CSH_DW_W{1'b1}};
      CSH_IRQ_DWSEL_DATA: irq_tbl_wmask[CSH_IRQ_TABLE_DATA_LSB+:CSH_DW_W] = {CSH_DW_W{1'b1}};
      default:            irq_tbl_wmask = {CSH_IRQ_TABLE_W{1'b0}};
    endcase
  end

  wire                irq_lk_vec_ok = (dma_lookup_vector < VEC_LIMIT);
  wire                irq_tbl_ren = (dma_lookup_valid && irq_lk_vec_ok) || (irq_acc_rd && irq_acc_table);
  wire [CSH_IV_W-1:0] irq_tbl_raddr = dma_lookup_valid ? dma_lookup_vector : irq_acc_vec;

  csh_ram_1r1w #(
    .DEPTH(NUM_VEC),
    .WIDTH(CSH_IRQ_TABLE_W),
    .SHAPE(CSH_SHAPE_RF_64X64)
  ) u_table (
    .clk      (clk),
    .ram_ren  (irq_tbl_ren),
    .ram_raddr(irq_tbl_raddr),
    .ram_rdata(irq_tbl_rdata),
    .ram_wen  (irq_entry_wr),
    .ram_waddr(irq_acc_vec),
    .ram_wdata(irq_tbl_wdata),
    .ram_wmask(irq_tbl_wmask)
  );

  // ----------------------------------------------------------------------------
  // BAR0 read data and response
  // ----------------------------------------------------------------------------
  reg                         irq_acc_valid_s1;
  reg                         irq_acc_table_s1;
  reg                         irq_acc_pba_s1;
  reg [  CSH_IRQ_DWSEL_W-1:0] irq_acc_dword_s1;
  reg [         CSH_IV_W-1:0] irq_acc_vec_s1;
  reg [CSH_IRQ_PBA_IDX_W-1:0] irq_acc_pidx_s1;
  reg                         irq_rsp_valid_s2;
  reg [         CSH_DW_W-1:0] irq_rsp_rdata_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_acc_valid_s1 <= 1'b0;
      irq_acc_table_s1 <= 1'b0;
      irq_acc_pba_s1   <= 1'b0;
      irq_acc_dword_s1 <= {CSH_IRQ_DWSEL_W{1'b0}};
      irq_acc_vec_s1   <= {CSH_IV_W{1'b0}};
      irq_acc_pidx_s1  <= {CSH_IRQ_PBA_IDX_W{1'b0}};
    end else begin
      irq_acc_valid_s1 <= irq_acc_take;
      if (irq_acc_take) begin
        irq_acc_table_s1 <= irq_acc_rd && irq_acc_table;
        irq_acc_pba_s1   <= irq_acc_rd && irq_acc_pba;
        irq_acc_dword_s1 <= irq_acc_dword;
        irq_acc_vec_s1   <= irq_acc_vec;
        irq_acc_pidx_s1  <= regs_msix_addr[CSH_IRQ_PBA_IDX_LSB+:CSH_IRQ_PBA_IDX_W];
      end
    end
  end

  wire [CSH_IRQ_PBA_W-1:0] irq_pba_wide = {{(CSH_IRQ_PBA_W - NUM_VEC) {1'b0}}, irq_pba_q};
  reg  [     CSH_DW_W-1:0] irq_rdata_s1;

  always @(*) begin
    irq_rdata_s1 = {CSH_DW_W{1'b0}};
    if (irq_acc_table_s1) begin
      case (irq_acc_dword_s1)
        CSH_IRQ_DWSEL_LO:   irq_rdata_s1 = irq_tbl_rdata[CSH_IRQ_TABLE_LO_LSB+:CSH_DW_W];
        CSH_IRQ_DWSEL_HI:   irq_rdata_s1 = irq_tbl_rdata[CSH_IRQ_TABLE_HI_LSB+:CSH_DW_W];
        CSH_IRQ_DWSEL_DATA: irq_rdata_s1 = irq_tbl_rdata[CSH_IRQ_TABLE_DATA_LSB+:CSH_DW_W];
        default:            irq_rdata_s1 = {{(CSH_DW_W - 1) {1'b0}}, irq_mask_q[irq_acc_vec_s1]};
      endcase
    end else if (irq_acc_pba_s1) begin
      if (irq_acc_pidx_s1 == {CSH_IRQ_PBA_IDX_W{1'b0}}) begin
        irq_rdata_s1 = irq_pba_wide[CSH_DW_W-1:0];
      end else if (irq_acc_pidx_s1 == {{(CSH_IRQ_PBA_IDX_W - 1) {1'b0}}, 1'b1}) begin
        irq_rdata_s1 = irq_pba_wide[CSH_IRQ_PBA_W-1:CSH_DW_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_rsp_valid_s2 <= 1'b0;
      irq_rsp_rdata_s2 <= {CSH_DW_W{1'b0}};
    end else begin
      irq_rsp_valid_s2 <= irq_acc_valid_s1;
      if (irq_acc_valid_s1) begin
        irq_rsp_rdata_s2 <= irq_rdata_s1;
      end
    end
  end

  assign irq_msix_rsp_valid = irq_rsp_valid_s2;
  assign irq_msix_rsp_rdata = irq_rsp_rdata_s2;

  // ----------------------------------------------------------------------------
  // Message lookup
  // ----------------------------------------------------------------------------
  reg                   irq_lk_valid_s1;
  reg                   irq_lk_ok_s1;
  reg [   CSH_IV_W-1:0] irq_lk_vec_s1;
  reg                   irq_lk_valid_s2;
  reg                   irq_lk_send_s2;
  reg [CSH_HADDR_W-1:0] irq_lk_addr_s2;
  reg [   CSH_DW_W-1:0] irq_lk_data_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_lk_valid_s1 <= 1'b0;
      irq_lk_ok_s1    <= 1'b0;
      irq_lk_vec_s1   <= {CSH_IV_W{1'b0}};
    end else begin
      irq_lk_valid_s1 <= dma_lookup_valid;
      if (dma_lookup_valid) begin
        irq_lk_ok_s1  <= irq_lk_vec_ok;
        irq_lk_vec_s1 <= dma_lookup_vector;
      end
    end
  end

  // Mask, function mask and enable are sampled here, in the cycle the table
  // row is read out.
  wire irq_lk_masked_s1 = irq_mask_q[irq_lk_vec_s1] || msix_fn_mask;
  wire irq_lk_live_s1 = irq_lk_valid_s1 && irq_lk_ok_s1 && msix_enable;
  wire irq_lk_send_s1 = irq_lk_live_s1 && !irq_lk_masked_s1;
  wire irq_lk_hold_s1 = irq_lk_live_s1 && irq_lk_masked_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_lk_valid_s2 <= 1'b0;
      irq_lk_send_s2  <= 1'b0;
      irq_lk_addr_s2  <= {CSH_HADDR_W{1'b0}};
      irq_lk_data_s2  <= {CSH_DW_W{1'b0}};
    end else begin
      irq_lk_valid_s2 <= irq_lk_valid_s1;
      irq_lk_send_s2  <= irq_lk_send_s1;
      if (irq_lk_valid_s1) begin
        irq_lk_addr_s2 <= {
          irq_tbl_rdata[CSH_IRQ_TABLE_HI_LSB+:CSH_DW_W], irq_tbl_rdata[CSH_IRQ_TABLE_LO_LSB+:CSH_DW_W]
        };
        irq_lk_data_s2 <= irq_tbl_rdata[CSH_IRQ_TABLE_DATA_LSB+:CSH_DW_W];
      end
    end
  end

  assign irq_lookup_valid = irq_lk_valid_s2;
  assign irq_lookup_send  = irq_lk_send_s2;
  assign irq_lookup_addr  = irq_lk_addr_s2;
  assign irq_lookup_data  = irq_lk_data_s2;

  // ----------------------------------------------------------------------------
  // Mask, pending and resend bits
  // ----------------------------------------------------------------------------
  wire                irq_resend_take;
  wire                irq_resend_found;
  wire [ NUM_VEC-1:0] irq_resend_onehot;
  wire [CSH_IV_W-1:0] irq_resend_vector;
  wire [ NUM_VEC-1:0] irq_resend_live = irq_resend_q & irq_pba_q;
  wire                irq_fn_fall = irq_fn_mask_q && !msix_fn_mask;

  csh_ffs #(
    .WIDTH(NUM_VEC)
  ) u_resend_ffs (
    .ffs_in    (irq_resend_live),
    .ffs_found (irq_resend_found),
    .ffs_onehot(irq_resend_onehot),
    .ffs_index (irq_resend_vector)
  );

  genvar v;
  generate
    for (v = 0; v < NUM_VEC; v = v + 1) begin : g_vec
      wire irq_vc_hit = irq_vctrl_wr && (irq_acc_vec == v);
      wire irq_unmask = irq_vc_hit && irq_mask_q[v] && !regs_msix_wdata[CSH_BAR0_MSIX_MASK_LSB];
      wire irq_lk_hit = (irq_lk_vec_s1 == v);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          irq_mask_q[v]   <= 1'b1;
          irq_pba_q[v]    <= 1'b0;
          irq_resend_q[v] <= 1'b0;
        end else begin
          if (irq_vc_hit) begin
            irq_mask_q[v] <= regs_msix_wdata[CSH_BAR0_MSIX_MASK_LSB];
          end

          if (irq_lk_hold_s1 && irq_lk_hit) begin
            irq_pba_q[v] <= 1'b1;
          end else if (irq_lk_send_s1 && irq_lk_hit) begin
            irq_pba_q[v] <= 1'b0;
          end

          if (irq_unmask || irq_fn_fall) begin
            irq_resend_q[v] <= 1'b1;
          end else if (!irq_resend_live[v] || (irq_resend_take && irq_resend_onehot[v])) begin
            irq_resend_q[v] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_fn_mask_q <= 1'b0;
    end else begin
      irq_fn_mask_q <= msix_fn_mask;
    end
  end

  // ----------------------------------------------------------------------------
  // Aggregation
  // ----------------------------------------------------------------------------
  csh_irq_agg #(
    .NUM_QUEUES(NUM_QUEUES)
  ) u_agg (
    .clk              (clk),
    .rst_n            (rst_n),
    .cpl_irq_valid    (cpl_irq_valid),
    .cpl_irq_ready    (cpl_irq_ready),
    .cpl_irq_cqid     (cpl_irq_cqid),
    .cpl_cqe_valid    (cpl_cqe_valid),
    .cpl_cqe_ready    (cpl_cqe_ready),
    .irq_qrd_valid    (irq_qrd_valid),
    .irq_qrd_ready    (irq_qrd_ready),
    .irq_qrd_qid      (irq_qrd_qid),
    .qctx_irq_rd_valid(qctx_irq_rd_valid),
    .qctx_rd_row      (qctx_rd_row),
    .qctx_evt_valid   (qctx_evt_valid),
    .qctx_evt_op      (qctx_evt_op),
    .qctx_evt_qid     (qctx_evt_qid),
    .fw_agg_tick      (fw_agg_tick),
    .irq_resend_valid (irq_resend_found),
    .irq_resend_vector(irq_resend_vector),
    .irq_resend_take  (irq_resend_take),
    .irq_token_valid  (irq_token_valid),
    .irq_token_ready  (irq_token_ready),
    .irq_token_vector (irq_token_vector)
  );

endmodule
