// ============================================================================
// csh_dma_wr_gate.v
// Host write bursts held until their buffer reads
// ============================================================================

module csh_dma_wr_gate (
  clk,
  rst_n,
  gate_alloc,
  gate_alloc_entry,
  ar_take,
  ar_take_entry,
  ar_take_ofs,
  ar_take_skip,
  gate_stop,
  cand_valid,
  cand_ready,
  cand_addr,
  cand_len,
  cand_last,
  cand_entry,
  cand_base,
  cand_key,
  data_aw_valid,
  data_aw_ready,
  data_aw_addr,
  data_aw_len,
  data_aw_entry,
  gate_end_valid,
  gate_end_entry,
  keep_valid,
  keep_ready,
  keep_go,
  gate_idle
);

  `include "csh_params.vh"
  `include "csh_dma_wr_defs.vh"
  `include "csh_clog2.vh"

  localparam NUM = CSH_DMA_WR_CHUNKS;
  localparam EW = CSH_DMA_WR_ENTRY_W;
  localparam OW = CSH_DMA_WR_OFS_W;
  localparam BLOCK_LSB = CSH_DMA_WR_BUF_BLOCK_W + CSH_BEAT_SHIFT;
  localparam KEEP_CW = csh_clog2(CSH_DMA_WR_KEEP_DEPTH + 1);

  localparam integer KEEP_FULL_INT = CSH_DMA_WR_KEEP_DEPTH;
  localparam [KEEP_CW-1:0] KEEP_FULL = KEEP_FULL_INT[KEEP_CW-1:0];

  input wire clk;
  input wire rst_n;

  input wire gate_alloc;
  input wire [EW-1:0] gate_alloc_entry;

  input wire ar_take;
  input wire [EW-1:0] ar_take_entry;
  input wire [OW-1:0] ar_take_ofs;
  input wire ar_take_skip;
  output wire [NUM-1:0] gate_stop;

  input wire cand_valid;
  output wire cand_ready;
  input wire [CSH_HADDR_W-1:0] cand_addr;
  input wire [CSH_DMA_WR_LEN_W-1:0] cand_len;
  input wire cand_last;
  input wire [EW-1:0] cand_entry;
  input wire [OW-1:0] cand_base;
  input wire [OW-1:0] cand_key;

  output wire data_aw_valid;
  input wire data_aw_ready;
  output wire [CSH_HADDR_W-1:0] data_aw_addr;
  output wire [CSH_DMA_WR_LEN_W-1:0] data_aw_len;
  output wire [EW-1:0] data_aw_entry;

  output wire gate_end_valid;
  output wire [EW-1:0] gate_end_entry;

  output wire keep_valid;
  input wire keep_ready;
  output wire keep_go;

  output wire gate_idle;

  // ----------------------------------------------------------------------------
  // Buffer read progress per entry
  // ----------------------------------------------------------------------------
  // Buffer bursts of a chunk are taken in chunk order, so the start of the
  // latest one and the start of the first skipped one say how far its reads
  // went. Once one burst is skipped, every later burst of the chunk is.
  reg [NUM-1:0] prog_seen_q;
  reg [NUM-1:0] prog_stop_q;
  reg [ OW-1:0] prog_ofs_q     [0:NUM-1];
  reg [ OW-1:0] prog_stop_ofs_q[0:NUM-1];

  genvar e;

  generate
    for (e = 0; e < NUM; e = e + 1) begin : g_prog
      localparam [EW-1:0] ENTRY = e;

      wire prog_alloc = gate_alloc && (gate_alloc_entry == ENTRY);
      wire prog_take = ar_take && (ar_take_entry == ENTRY);
      wire prog_first_skip = prog_take && ar_take_skip && !prog_stop_q[e];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          prog_seen_q[e] <= 1'b0;
          prog_stop_q[e] <= 1'b0;
        end else if (prog_alloc) begin
          prog_seen_q[e] <= 1'b0;
          prog_stop_q[e] <= 1'b0;
        end else if (prog_take) begin
          prog_seen_q[e] <= 1'b1;
          if (ar_take_skip) begin
            prog_stop_q[e] <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (prog_take) begin
          prog_ofs_q[e] <= ar_take_ofs;
        end
        if (prog_first_skip) begin
          prog_stop_ofs_q[e] <= ar_take_ofs;
        end
      end
    end
  endgenerate

  assign gate_stop = prog_stop_q;

  // ----------------------------------------------------------------------------
  // Candidate register
  // ----------------------------------------------------------------------------
  // The buffer burst that holds the first byte of a host burst starts at the
  // segment start or at a 512-byte block of the chunk, whichever is later.
  reg                         gate_valid_q;
  reg  [     CSH_HADDR_W-1:0] gate_addr_q;
  reg  [CSH_DMA_WR_LEN_W-1:0] gate_len_q;
  reg                         gate_last_q;
  reg  [              EW-1:0] gate_entry_q;
  reg  [              OW-1:0] gate_start_q;

  wire [              OW-1:0] cand_ofs = cand_addr[OW-1:0] - cand_key;
  wire                        cand_in_base = (cand_ofs[OW-1:BLOCK_LSB] == cand_base[OW-1:BLOCK_LSB]);
  wire [              OW-1:0] cand_start = cand_in_base ? cand_base : {cand_ofs[OW-1:BLOCK_LSB], {BLOCK_LSB{1'b0}}};
  wire                        gate_leave;

  assign cand_ready = !gate_valid_q || gate_leave;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_valid_q <= 1'b0;
    end else if (cand_ready) begin
      gate_valid_q <= cand_valid;
    end
  end

  always @(posedge clk) begin
    if (cand_valid && cand_ready) begin
      gate_addr_q  <= cand_addr;
      gate_len_q   <= cand_len;
      gate_last_q  <= cand_last;
      gate_entry_q <= cand_entry;
      gate_start_q <= cand_start;
    end
  end

  // ----------------------------------------------------------------------------
  // Issue or drop
  // ----------------------------------------------------------------------------
  // A host burst waits until the buffer burst holding its first byte is taken.
  // It is issued if that burst was read and dropped if it was skipped. A
  // burst issued this way may take later bytes from a skipped buffer burst,
  // which go out with their strobes clear, but its buffer AR was asserted
  // before the recorded error closed the window.
  wire [KEEP_CW-1:0] keep_count;
  wire               keep_room = (keep_count != KEEP_FULL);
  wire               gate_decided = prog_seen_q[gate_entry_q] && (prog_ofs_q[gate_entry_q] >= gate_start_q);
  wire               gate_skipped = prog_stop_q[gate_entry_q] && (prog_stop_ofs_q[gate_entry_q] <= gate_start_q);
  wire               gate_go = gate_decided && !gate_skipped;
  wire               gate_drop = gate_valid_q && gate_skipped && keep_room;

  assign data_aw_valid  = gate_valid_q && gate_go && keep_room;
  assign data_aw_addr   = gate_addr_q;
  assign data_aw_len    = gate_len_q;
  assign data_aw_entry  = gate_entry_q;

  assign gate_leave     = (data_aw_valid && data_aw_ready) || gate_drop;
  assign gate_end_valid = gate_leave && gate_last_q;
  assign gate_end_entry = gate_entry_q;

  // ----------------------------------------------------------------------------
  // Decisions for the realigner
  // ----------------------------------------------------------------------------
  wire keep_in_ready;

  csh_fifo #(
    .WIDTH(1),
    .DEPTH(CSH_DMA_WR_KEEP_DEPTH)
  ) u_keep_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (gate_leave && keep_in_ready),
    .in_ready  (keep_in_ready),
    .in_data   (!gate_skipped),
    .out_valid (keep_valid),
    .out_ready (keep_ready),
    .out_data  (keep_go),
    .fifo_count(keep_count)
  );

  assign gate_idle = !gate_valid_q && !keep_valid;

endmodule
