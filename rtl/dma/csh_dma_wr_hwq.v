// ============================================================================
// csh_dma_wr_hwq.v
// Host write queue, MSI-X lookup and response order
// ============================================================================

module csh_dma_wr_hwq (
  clk,
  rst_n,
  queue_run,
  m_axi_host_awvalid,
  m_axi_host_awready,
  m_axi_host_awid,
  m_axi_host_awaddr,
  m_axi_host_awlen,
  m_axi_host_awsize,
  m_axi_host_awburst,
  m_axi_host_wvalid,
  m_axi_host_wready,
  m_axi_host_wdata,
  m_axi_host_wstrb,
  m_axi_host_wlast,
  m_axi_host_bvalid,
  m_axi_host_bready,
  m_axi_host_bresp,
  data_aw_valid,
  data_aw_ready,
  data_aw_addr,
  data_aw_len,
  data_aw_entry,
  data_w_valid,
  data_w_ready,
  data_w_data,
  data_w_strb,
  data_w_last,
  cpl_cqe_valid,
  cpl_cqe_ready,
  cpl_cqe_addr,
  cpl_cqe_data,
  irq_token_valid,
  irq_token_ready,
  irq_token_vector,
  dma_lookup_valid,
  dma_lookup_vector,
  irq_lookup_valid,
  irq_lookup_send,
  irq_lookup_addr,
  irq_lookup_data,
  dma_msix_issued,
  dma_msix_done,
  dma_fatal,
  wresp_valid,
  wresp_room,
  wresp_kind,
  wresp_entry,
  wresp_addr,
  wresp_resp,
  queue_idle
);

  `include "csh_params.vh"
  `include "csh_dma_wr_defs.vh"
  `include "csh_clog2.vh"

  localparam MISC_W = 1 + CSH_HADDR_W + CSH_CQE_W;
  localparam RESP_W = CSH_DMA_WR_KIND_W + CSH_DMA_WR_ENTRY_W + CSH_HADDR_W;
  localparam MISC_CW = csh_clog2(CSH_DMA_WR_MISC_DEPTH + 1);
  localparam RESP_CW = csh_clog2(CSH_DMA_WR_RESP_DEPTH + 1);
  localparam ORDER_CW = csh_clog2(CSH_DMA_WR_ORDER_DEPTH + 1);

  localparam integer MISC_FULL_INT = CSH_DMA_WR_MISC_DEPTH;
  localparam integer RESP_FULL_INT = CSH_DMA_WR_RESP_DEPTH;
  localparam integer ORDER_FULL_INT = CSH_DMA_WR_ORDER_DEPTH;
  localparam [MISC_CW-1:0] MISC_FULL = MISC_FULL_INT[MISC_CW-1:0];
  localparam [RESP_CW-1:0] RESP_FULL = RESP_FULL_INT[RESP_CW-1:0];
  localparam [ORDER_CW-1:0] ORDER_FULL = ORDER_FULL_INT[ORDER_CW-1:0];

  input wire clk;
  input wire rst_n;
  input wire queue_run;

  output wire m_axi_host_awvalid;
  input wire m_axi_host_awready;
  output wire [CSH_HID_W-1:0] m_axi_host_awid;
  output wire [CSH_HADDR_W-1:0] m_axi_host_awaddr;
  output wire [CSH_AXLEN_W-1:0] m_axi_host_awlen;
  output wire [CSH_AXSIZE_W-1:0] m_axi_host_awsize;
  output wire [CSH_AXBURST_W-1:0] m_axi_host_awburst;
  output wire m_axi_host_wvalid;
  input wire m_axi_host_wready;
  output wire [CSH_HDATA_W-1:0] m_axi_host_wdata;
  output wire [CSH_HSTRB_W-1:0] m_axi_host_wstrb;
  output wire m_axi_host_wlast;
  input wire m_axi_host_bvalid;
  output wire m_axi_host_bready;
  input wire [CSH_RESP_W-1:0] m_axi_host_bresp;

  input wire data_aw_valid;
  output wire data_aw_ready;
  input wire [CSH_HADDR_W-1:0] data_aw_addr;
  input wire [CSH_DMA_WR_LEN_W-1:0] data_aw_len;
  input wire [CSH_DMA_WR_ENTRY_W-1:0] data_aw_entry;

  input wire data_w_valid;
  output wire data_w_ready;
  input wire [CSH_HDATA_W-1:0] data_w_data;
  input wire [CSH_HSTRB_W-1:0] data_w_strb;
  input wire data_w_last;

  input wire cpl_cqe_valid;
  output wire cpl_cqe_ready;
  input wire [CSH_HADDR_W-1:0] cpl_cqe_addr;
  input wire [CSH_CQE_W-1:0] cpl_cqe_data;
  input wire irq_token_valid;
  output wire irq_token_ready;
  input wire [CSH_IV_W-1:0] irq_token_vector;

  output wire dma_lookup_valid;
  output wire [CSH_IV_W-1:0] dma_lookup_vector;
  input wire irq_lookup_valid;
  input wire irq_lookup_send;
  input wire [CSH_HADDR_W-1:0] irq_lookup_addr;
  input wire [CSH_DW_W-1:0] irq_lookup_data;

  output wire [CSH_MSIX_CNT_W-1:0] dma_msix_issued;
  output wire [CSH_MSIX_CNT_W-1:0] dma_msix_done;
  output wire dma_fatal;

  output wire wresp_valid;
  input wire wresp_room;
  output wire [CSH_DMA_WR_KIND_W-1:0] wresp_kind;
  output wire [CSH_DMA_WR_ENTRY_W-1:0] wresp_entry;
  output wire [CSH_HADDR_W-1:0] wresp_addr;
  output wire [CSH_RESP_W-1:0] wresp_resp;

  output wire queue_idle;

  // ----------------------------------------------------------------------------
  // Shared queue intake
  // ----------------------------------------------------------------------------
  // CQ entries and tokens share one FIFO. A registered turn picks the side
  // that may push, so neither ready depends on the other side's valid.
  reg                misc_turn_token_q;
  wire [MISC_CW-1:0] misc_count;
  wire               misc_room = (misc_count != MISC_FULL);
  wire               misc_take_token = irq_token_valid && irq_token_ready;
  wire               misc_take_cqe = cpl_cqe_valid && cpl_cqe_ready;
  wire               misc_push = misc_take_token || misc_take_cqe;
  wire [ MISC_W-1:0] misc_in_data;
  wire               misc_in_ready;

  assign cpl_cqe_ready = queue_run && misc_room && !misc_turn_token_q;
  assign irq_token_ready = queue_run && misc_room && misc_turn_token_q;

  assign misc_in_data = misc_turn_token_q ?
                        {CSH_DMA_WR_MISC_TOKEN, {CSH_HADDR_W{1'b0}},
                         {(CSH_CQE_W - CSH_IV_W) {1'b0}}, irq_token_vector} :
                        {CSH_DMA_WR_MISC_CQE, cpl_cqe_addr, cpl_cqe_data};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misc_turn_token_q <= 1'b0;
    end else if (misc_turn_token_q) begin
      if (cpl_cqe_valid && (misc_take_token || !irq_token_valid)) begin
        misc_turn_token_q <= 1'b0;
      end
    end else begin
      if (irq_token_valid && (misc_take_cqe || !cpl_cqe_valid)) begin
        misc_turn_token_q <= 1'b1;
      end
    end
  end

  wire                   misc_valid;
  wire                   misc_pop;
  wire [     MISC_W-1:0] misc_head;
  wire                   misc_kind;
  wire [CSH_HADDR_W-1:0] misc_addr;
  wire [  CSH_CQE_W-1:0] misc_data;

  csh_fifo #(
    .WIDTH(MISC_W),
    .DEPTH(CSH_DMA_WR_MISC_DEPTH)
  ) u_misc_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (misc_push && misc_in_ready),
    .in_ready  (misc_in_ready),
    .in_data   (misc_in_data),
    .out_valid (misc_valid),
    .out_ready (misc_pop),
    .out_data  (misc_head),
    .fifo_count(misc_count)
  );

  assign {misc_kind, misc_addr, misc_data} = misc_head;

  // ----------------------------------------------------------------------------
  // Queue head and MSI-X lookup
  // ----------------------------------------------------------------------------
  reg  [CSH_DMA_WR_HEAD_W-1:0] head_state_q;
  reg                          head_lookup_q;
  reg  [         CSH_IV_W-1:0] head_vector_q;
  reg  [      CSH_HADDR_W-1:0] head_msg_addr_q;
  reg  [         CSH_DW_W-1:0] head_msg_data_q;
  reg  [   CSH_MSIX_CNT_W-1:0] head_issued_q;

  wire                         head_at_head = (head_state_q == CSH_DMA_WR_HEAD_CHECK) && misc_valid;
  wire                         head_ask = head_at_head && (misc_kind == CSH_DMA_WR_MISC_TOKEN);
  wire                         head_cqe_ready = head_at_head && (misc_kind == CSH_DMA_WR_MISC_CQE);
  wire                         head_msg_ready = (head_state_q == CSH_DMA_WR_HEAD_MESSAGE);
  wire                         head_answer = (head_state_q == CSH_DMA_WR_HEAD_LOOKUP) && irq_lookup_valid;
  wire                         head_drop = head_answer && !irq_lookup_send;
  wire                         head_send = head_answer && irq_lookup_send;
  wire                         head_pick;
  wire                         head_w_go;

  assign misc_pop          = head_drop || head_w_go;
  assign dma_lookup_valid  = head_lookup_q;
  assign dma_lookup_vector = head_vector_q;
  assign dma_msix_issued   = head_issued_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_state_q  <= CSH_DMA_WR_HEAD_CHECK;
      head_lookup_q <= 1'b0;
      head_vector_q <= {CSH_IV_W{1'b0}};
      head_issued_q <= {CSH_MSIX_CNT_W{1'b0}};
    end else begin
      head_lookup_q <= head_ask;

      if (head_ask) begin
        head_vector_q <= misc_data[CSH_IV_W-1:0];
      end

      if (head_send) begin
        head_issued_q <= head_issued_q + 1'b1;
      end

      case (head_state_q)
        CSH_DMA_WR_HEAD_CHECK: begin
          if (head_ask) begin
            head_state_q <= CSH_DMA_WR_HEAD_LOOKUP;
          end else if (head_pick) begin
            head_state_q <= CSH_DMA_WR_HEAD_SENT;
          end
        end
        CSH_DMA_WR_HEAD_LOOKUP: begin
          if (head_send) begin
            head_state_q <= CSH_DMA_WR_HEAD_MESSAGE;
          end else if (head_drop) begin
            head_state_q <= CSH_DMA_WR_HEAD_CHECK;
          end
        end
        CSH_DMA_WR_HEAD_MESSAGE: begin
          if (head_pick) begin
            head_state_q <= CSH_DMA_WR_HEAD_SENT;
          end
        end
        default: begin
          if (head_w_go) begin
            head_state_q <= CSH_DMA_WR_HEAD_CHECK;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (head_send) begin
      head_msg_addr_q <= irq_lookup_addr;
      head_msg_data_q <= irq_lookup_data;
    end
  end

  // ----------------------------------------------------------------------------
  // Burst pick and write address
  // ----------------------------------------------------------------------------
  // Data bursts and the shared queue alternate when both are waiting. Room is
  // judged on registered counts, so a pop in this cycle is not counted.
  reg                          aw_valid_q;
  reg  [      CSH_HADDR_W-1:0] aw_addr_q;
  reg  [ CSH_DMA_WR_LEN_W-1:0] aw_len_q;
  reg                          aw_prefer_misc_q;
  wire [          RESP_CW-1:0] resp_count;
  wire [         ORDER_CW-1:0] order_count;

  wire                         aw_free = !aw_valid_q || m_axi_host_awready;
  wire                         aw_room = (resp_count != RESP_FULL) && (order_count != ORDER_FULL);
  wire                         aw_go = aw_free && aw_room;
  wire                         misc_cand = head_cqe_ready || head_msg_ready;
  wire                         want_misc = misc_cand && (!data_aw_valid || aw_prefer_misc_q);
  wire                         pick_data = aw_go && data_aw_valid && !want_misc;
  wire                         pick_misc = aw_go && want_misc;

  wire [      CSH_HADDR_W-1:0] misc_aw_addr = head_msg_ready ? head_msg_addr_q : misc_addr;
  wire [CSH_DMA_WR_KIND_W-1:0] misc_aw_kind = head_msg_ready ? CSH_DMA_WR_KIND_MSIX : CSH_DMA_WR_KIND_CQE;
  wire [      CSH_HADDR_W-1:0] pick_addr = pick_misc ? misc_aw_addr : data_aw_addr;
  wire [CSH_DMA_WR_KIND_W-1:0] pick_kind = pick_misc ? misc_aw_kind : CSH_DMA_WR_KIND_DATA;

  assign head_pick     = pick_misc;
  assign data_aw_ready = pick_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q       <= 1'b0;
      aw_prefer_misc_q <= 1'b0;
    end else begin
      if (aw_free) begin
        aw_valid_q <= pick_data || pick_misc;
      end
      if (pick_data) begin
        aw_prefer_misc_q <= 1'b1;
      end else if (pick_misc) begin
        aw_prefer_misc_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pick_data || pick_misc) begin
      aw_addr_q <= pick_addr;
      aw_len_q  <= pick_misc ? {CSH_DMA_WR_LEN_W{1'b0}} : data_aw_len;
    end
  end

  assign m_axi_host_awvalid = aw_valid_q;
  assign m_axi_host_awid    = CSH_HOST_WRITE_ID;
  assign m_axi_host_awaddr  = aw_addr_q;
  assign m_axi_host_awlen   = {{(CSH_AXLEN_W - CSH_DMA_WR_LEN_W) {1'b0}}, aw_len_q};
  assign m_axi_host_awsize  = CSH_DMA_WR_AXSIZE_BEAT;
  assign m_axi_host_awburst = CSH_DMA_WR_AXBURST_INCR;

  // ----------------------------------------------------------------------------
  // Write order queue
  // ----------------------------------------------------------------------------
  wire order_valid;
  wire order_in_ready;
  wire order_head;
  wire order_pop;

  csh_fifo #(
    .WIDTH(1),
    .DEPTH(CSH_DMA_WR_ORDER_DEPTH)
  ) u_ord_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  ((pick_data || pick_misc) && order_in_ready),
    .in_ready  (order_in_ready),
    .in_data   (pick_misc ? CSH_DMA_WR_ORDER_MISC : CSH_DMA_WR_ORDER_DATA),
    .out_valid (order_valid),
    .out_ready (order_pop),
    .out_data  (order_head),
    .fifo_count(order_count)
  );

  // ----------------------------------------------------------------------------
  // Write data
  // ----------------------------------------------------------------------------
  reg                    w_valid_q;
  reg  [CSH_HDATA_W-1:0] w_data_q;
  reg  [CSH_HSTRB_W-1:0] w_strb_q;
  reg                    w_last_q;

  wire                   w_free = !w_valid_q || m_axi_host_wready;
  wire                   w_data_go = data_w_valid && data_w_ready;
  wire                   w_misc_msg = (misc_kind == CSH_DMA_WR_MISC_TOKEN);

  assign data_w_ready = w_free && order_valid && (order_head == CSH_DMA_WR_ORDER_DATA);
  assign head_w_go     = w_free && order_valid && (order_head == CSH_DMA_WR_ORDER_MISC) &&
                       (head_state_q == CSH_DMA_WR_HEAD_SENT);
  assign order_pop = (w_data_go && data_w_last) || head_w_go;

  // A CQ entry fills one half of the beat and a message one dword, so the
  // payload is replicated across the lanes and the strobes pick the bytes.
  wire [CSH_HDATA_W-1:0] misc_w_data = w_misc_msg ? {(CSH_HDATA_W / CSH_DW_W) {head_msg_data_q}} :
                                       {(CSH_HDATA_W / CSH_CQE_W) {misc_data}};
  wire [CSH_HSTRB_W-1:0] misc_w_half = {{(CSH_HSTRB_W / 2) {1'b0}}, {(CSH_HSTRB_W / 2) {1'b1}}};
  wire [CSH_HSTRB_W-1:0] misc_w_dword = {{(CSH_HSTRB_W - 4) {1'b0}}, 4'hF};
  wire [CSH_HSTRB_W-1:0] misc_w_cqe = misc_addr[4] ? ~misc_w_half : misc_w_half;
  wire [CSH_HSTRB_W-1:0] misc_w_msg = misc_w_dword << {head_msg_addr_q[4:2], 2'b00};
  wire [CSH_HSTRB_W-1:0] misc_w_strb = w_misc_msg ? misc_w_msg : misc_w_cqe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
    end else if (w_free) begin
      w_valid_q <= w_data_go || head_w_go;
    end
  end

  always @(posedge clk) begin
    if (w_data_go) begin
      w_data_q <= data_w_data;
      w_strb_q <= data_w_strb;
      w_last_q <= data_w_last;
    end else if (head_w_go) begin
      w_data_q <= misc_w_data;
      w_strb_q <= misc_w_strb;
      w_last_q <= 1'b1;
    end
  end

  assign m_axi_host_wvalid = w_valid_q;
  assign m_axi_host_wdata  = w_data_q;
  assign m_axi_host_wstrb  = w_strb_q;
  assign m_axi_host_wlast  = w_last_q;

  // ----------------------------------------------------------------------------
  // Write response order
  // ----------------------------------------------------------------------------
  wire              resp_valid;
  wire              resp_in_ready;
  wire [RESP_W-1:0] resp_head;
  wire              resp_take;

  csh_fifo #(
    .WIDTH(RESP_W),
    .DEPTH(CSH_DMA_WR_RESP_DEPTH)
  ) u_resp_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  ((pick_data || pick_misc) && resp_in_ready),
    .in_ready  (resp_in_ready),
    .in_data   ({pick_kind, data_aw_entry, pick_addr}),
    .out_valid (resp_valid),
    .out_ready (resp_take),
    .out_data  (resp_head),
    .fifo_count(resp_count)
  );

  assign m_axi_host_bready                     = queue_run && resp_valid && wresp_room;
  assign resp_take                             = m_axi_host_bvalid && m_axi_host_bready;

  assign wresp_valid                           = resp_take;
  assign wresp_resp                            = m_axi_host_bresp;
  assign {wresp_kind, wresp_entry, wresp_addr} = resp_head;

  // ----------------------------------------------------------------------------
  // Message responses and fatal pulse
  // ----------------------------------------------------------------------------
  reg [CSH_MSIX_CNT_W-1:0] msix_done_q;
  reg                      fatal_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msix_done_q <= {CSH_MSIX_CNT_W{1'b0}};
      fatal_q     <= 1'b0;
    end else begin
      if (resp_take && (wresp_kind == CSH_DMA_WR_KIND_MSIX)) begin
        msix_done_q <= msix_done_q + 1'b1;
      end
      fatal_q <= resp_take && (wresp_kind == CSH_DMA_WR_KIND_CQE) && m_axi_host_bresp[CSH_DMA_WR_RESP_ERR_BIT];
    end
  end

  assign dma_msix_done = msix_done_q;
  assign dma_fatal = fatal_q;

  assign queue_idle = !misc_valid && (head_state_q == CSH_DMA_WR_HEAD_CHECK) && !head_lookup_q &&
                    !aw_valid_q && !w_valid_q && !order_valid && !resp_valid;

endmodule
