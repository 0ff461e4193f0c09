// ============================================================================
// csh_axi_chk.sv
// AXI4 master port protocol checker
// ============================================================================

module csh_axi_chk #(
    parameter int ADDR_W           = 64,
    parameter int ID_W             = 5,
    parameter int DATA_W           = 256,
    parameter int MAX_LEN          = 15,
    parameter int MAX_READS        = 32,
    parameter int MAX_READS_PER_ID = 32
) (
    input logic                clk,
    input logic                rst_n,
    // Write address
    input logic                awvalid,
    input logic                awready,
    input logic [    ID_W-1:0] awid,
    input logic [  ADDR_W-1:0] awaddr,
    input logic [         7:0] awlen,
    input logic [         2:0] awsize,
    input logic [         1:0] awburst,
    // Write data
    input logic                wvalid,
    input logic                wready,
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                wlast,
    // Write response
    input logic                bvalid,
    input logic                bready,
    input logic [    ID_W-1:0] bid,
    input logic [         1:0] bresp,
    // Read address
    input logic                arvalid,
    input logic                arready,
    input logic [    ID_W-1:0] arid,
    input logic [  ADDR_W-1:0] araddr,
    input logic [         7:0] arlen,
    input logic [         2:0] arsize,
    input logic [         1:0] arburst,
    // Read data
    input logic                rvalid,
    input logic                rready,
    input logic [    ID_W-1:0] rid,
    input logic [  DATA_W-1:0] rdata,
    input logic [         1:0] rresp,
    input logic                rlast
);

  localparam int         IDS      = 1 << ID_W;
  localparam int         MAX_SIZE = $clog2(DATA_W / 8);
  localparam logic [1:0] BURST_INCR = 2'b01;

  // ----------------------------------------------------------------------------
  // Channel handshakes
  // ----------------------------------------------------------------------------
  csh_vr_chk #(
      .WIDTH(ID_W + ADDR_W + 8 + 3 + 2)
  ) u_aw_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(awvalid),
      .ready(awready),
      .data ({awid, awaddr, awlen, awsize, awburst})
  );

  csh_vr_chk #(
      .WIDTH(DATA_W + DATA_W / 8 + 1)
  ) u_w_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(wvalid),
      .ready(wready),
      .data ({wdata, wstrb, wlast})
  );

  csh_vr_chk #(
      .WIDTH(ID_W + 2)
  ) u_b_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(bvalid),
      .ready(bready),
      .data ({bid, bresp})
  );

  csh_vr_chk #(
      .WIDTH(ID_W + ADDR_W + 8 + 3 + 2)
  ) u_ar_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(arvalid),
      .ready(arready),
      .data ({arid, araddr, arlen, arsize, arburst})
  );

  csh_vr_chk #(
      .WIDTH(ID_W + DATA_W + 2 + 1)
  ) u_r_vr_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rvalid),
      .ready(rready),
      .data ({rid, rdata, rresp, rlast})
  );

  // ----------------------------------------------------------------------------
  // Burst shape
  // ----------------------------------------------------------------------------
  function automatic logic crosses_page(logic [ADDR_W-1:0] addr, logic [7:0] len,
                                        logic [2:0] size);
    logic [ADDR_W-1:0] first;
    logic [ADDR_W-1:0] last;
    first = addr & ({ADDR_W{1'b1}} << size);
    last  = first + (ADDR_W'(len) << size);
    return first[ADDR_W-1:12] != last[ADDR_W-1:12];
  endfunction

  a_aw_incr :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awburst == BURST_INCR)
  else $error("csh_axi_chk: AWBURST %b is not INCR", awburst);

  a_aw_size :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> 32'(awsize) <= MAX_SIZE)
  else $error("csh_axi_chk: AWSIZE %0d wider than the bus", awsize);

  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> 32'(awlen) <= MAX_LEN)
  else $error("csh_axi_chk: AWLEN %0d above %0d", awlen, MAX_LEN);

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> !crosses_page(awaddr, awlen, awsize))
  else $error("csh_axi_chk: write burst at %h len %0d crosses 4 KiB", awaddr, awlen);

  a_ar_incr :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arburst == BURST_INCR)
  else $error("csh_axi_chk: ARBURST %b is not INCR", arburst);

  a_ar_size :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> 32'(arsize) <= MAX_SIZE)
  else $error("csh_axi_chk: ARSIZE %0d wider than the bus", arsize);

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> 32'(arlen) <= MAX_LEN)
  else $error("csh_axi_chk: ARLEN %0d above %0d", arlen, MAX_LEN);

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> !crosses_page(araddr, arlen, arsize))
  else $error("csh_axi_chk: read burst at %h len %0d crosses 4 KiB", araddr, arlen);

  // ----------------------------------------------------------------------------
  // Write bookkeeping
  // ----------------------------------------------------------------------------
  typedef struct {
    logic [ID_W-1:0] id;
    int unsigned     len;
  } aw_entry_t;

  aw_entry_t   aw_pending[$];
  int unsigned w_pending[$];
  int unsigned w_beats;
  int unsigned b_ready_count[IDS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_pending.delete();
      w_pending.delete();
      w_beats <= 0;
      for (int i = 0; i < IDS; i++) begin
        b_ready_count[i] <= 0;
      end
    end else begin
      // Response first, as a B never answers a burst finished in its own cycle
      if (bvalid && bready) begin
        if (b_ready_count[bid] == 0) begin
          $error("csh_axi_chk: B for ID %0d with no complete write outstanding", bid);
        end else begin
          b_ready_count[bid] <= b_ready_count[bid] - 1;
        end
      end

      if (awvalid && awready) begin
        if (w_pending.size() > 0) begin
          a_w_ahead_len :
          assert (w_pending[0] == 32'(awlen) + 1)
          else $error("csh_axi_chk: write burst of %0d beats for AWLEN %0d", w_pending[0], awlen);
          void'(w_pending.pop_front());
          b_ready_count[awid] <= b_ready_count[awid] + 1;
        end else begin
          aw_pending.push_back('{id: awid, len: 32'(awlen)});
        end
      end

      if (wvalid && wready) begin
        if (w_pending.size() == 0 && aw_pending.size() > 0) begin
          a_wlast_beat :
          assert (wlast == (w_beats == aw_pending[0].len))
          else $error("csh_axi_chk: WLAST %b on beat %0d of AWLEN %0d", wlast, w_beats, aw_pending[0].len);
        end
        if (wlast) begin
          if (w_pending.size() == 0 && aw_pending.size() > 0) begin
            b_ready_count[aw_pending[0].id] <= b_ready_count[aw_pending[0].id] + 1;
            void'(aw_pending.pop_front());
          end else begin
            w_pending.push_back(w_beats + 1);
          end
          w_beats <= 0;
        end else begin
          w_beats <= w_beats + 1;
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Read bookkeeping
  // ----------------------------------------------------------------------------
  int unsigned rd_lens[IDS][$];
  int unsigned rd_beats[IDS];
  int unsigned rd_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        rd_lens[i].delete();
        rd_beats[i] <= 0;
      end
      rd_total <= 0;
    end else begin
      automatic int unsigned total = rd_total;

      if (rvalid && rready) begin
        if (rd_lens[rid].size() == 0) begin
          $error("csh_axi_chk: R for ID %0d with no read outstanding", rid);
        end else begin
          a_rlast_beat :
          assert (rlast == (rd_beats[rid] == rd_lens[rid][0]))
          else $error("csh_axi_chk: RLAST %b on beat %0d of ARLEN %0d for ID %0d",
                      rlast, rd_beats[rid], rd_lens[rid][0], rid);
          if (rlast) begin
            void'(rd_lens[rid].pop_front());
            rd_beats[rid] <= 0;
            total = total - 1;
          end else begin
            rd_beats[rid] <= rd_beats[rid] + 1;
          end
        end
      end

      if (arvalid && arready) begin
        a_reads_per_id :
        assert (rd_lens[arid].size() < MAX_READS_PER_ID)
        else $error("csh_axi_chk: more than %0d reads outstanding on ID %0d", MAX_READS_PER_ID, arid);
        a_reads_total :
        assert (total < MAX_READS)
        else $error("csh_axi_chk: more than %0d reads outstanding", MAX_READS);
        rd_lens[arid].push_back(32'(arlen));
        total = total + 1;
      end

      rd_total <= total;
    end
  end

endmodule
