// ============================================================================
// csh_fetch_arb.v
// Round-robin and weighted round-robin SQ arbiter
// ============================================================================

module csh_fetch_arb #(
  parameter NUM_QUEUES = 33
) (
  clk,
  rst_n,
  arb_cand,
  arb_active,
  arb_unclassed,
  arb_urgent,
  arb_high,
  arb_medium,
  arb_low,
  arb_wrr,
  arb_hpw,
  arb_mpw,
  arb_lpw,
  arb_used_n,
  arb_used_high,
  arb_used_medium,
  arb_used_low,
  arb_pick_valid,
  arb_pick_qid,
  arb_pick_accept
);

  `include "csh_params.vh"
  `include "csh_msg.vh"
  `include "csh_fetch_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [NUM_QUEUES-1:0] arb_cand;
  input wire [NUM_QUEUES-1:0] arb_active;
  input wire arb_unclassed;
  input wire [NUM_QUEUES-1:0] arb_urgent;
  input wire [NUM_QUEUES-1:0] arb_high;
  input wire [NUM_QUEUES-1:0] arb_medium;
  input wire [NUM_QUEUES-1:0] arb_low;
  input wire arb_wrr;
  input wire [CSH_WEIGHT_W-1:0] arb_hpw;
  input wire [CSH_WEIGHT_W-1:0] arb_mpw;
  input wire [CSH_WEIGHT_W-1:0] arb_lpw;
  input wire [CSH_FETCH_N_W-1:0] arb_used_n;
  input wire arb_used_high;
  input wire arb_used_medium;
  input wire arb_used_low;
  output wire arb_pick_valid;
  output reg [CSH_QID_W-1:0] arb_pick_qid;
  input wire arb_pick_accept;

  // ----------------------------------------------------------------------------
  // Class requests
  // ----------------------------------------------------------------------------
  // The admin SQ is served ahead of every class and never counts in one
  wire [        NUM_QUEUES-1:0] arb_io_mask = {{(NUM_QUEUES - 1) {1'b1}}, 1'b0};

  wire [        NUM_QUEUES-1:0] arb_urgent_req = arb_cand & arb_urgent & arb_io_mask;
  wire [        NUM_QUEUES-1:0] arb_high_req = arb_cand & arb_high & arb_io_mask;
  wire [        NUM_QUEUES-1:0] arb_medium_req = arb_cand & arb_medium & arb_io_mask;
  wire [        NUM_QUEUES-1:0] arb_low_req = arb_cand & arb_low & arb_io_mask;

  wire                          arb_urgent_any = |arb_urgent_req;
  wire                          arb_high_any = |arb_high_req;
  wire                          arb_medium_any = |arb_medium_req;
  wire                          arb_low_any = |arb_low_req;

  // A busy SQ still holds its class: the classes below it wait rather than
  // take its turn while its pick is on the way through the pipeline
  wire                          arb_admin_hold = arb_active[0];
  wire                          arb_urgent_hold = |(arb_active & arb_urgent & arb_io_mask);
  wire                          arb_high_live = |(arb_active & arb_high & arb_io_mask);
  wire                          arb_medium_live = |(arb_active & arb_medium & arb_io_mask);
  wire                          arb_low_live = |(arb_active & arb_low & arb_io_mask);

  // ----------------------------------------------------------------------------
  // Class credits
  // ----------------------------------------------------------------------------
  // Credits are counted in entries and charged when the read is issued, some
  // picks after the arbiter chose the class. A class may therefore overdraw,
  // and the deficit is carried into the next round.
  reg  [CSH_FETCH_CREDIT_W-1:0] arb_high_credit_q;
  reg  [CSH_FETCH_CREDIT_W-1:0] arb_medium_credit_q;
  reg  [CSH_FETCH_CREDIT_W-1:0] arb_low_credit_q;

  function credit_positive;
    input [CSH_FETCH_CREDIT_W-1:0] credit;
    begin
      credit_positive = !credit[CSH_FETCH_CREDIT_W-1] && (credit != {CSH_FETCH_CREDIT_W{1'b0}});
    end
  endfunction

  // Deficit kept, surplus of an idle class dropped, then one round of weight
  function [CSH_FETCH_CREDIT_W-1:0] credit_next;
    input [CSH_FETCH_CREDIT_W-1:0] credit;
    input refill;
    input [CSH_WEIGHT_W-1:0] weight;
    input used;
    input [CSH_FETCH_N_W-1:0] used_n;
    reg [CSH_FETCH_CREDIT_W-1:0] base;
    begin
      base = credit;
      if (refill) begin
        base = (credit[CSH_FETCH_CREDIT_W-1] ? credit : {CSH_FETCH_CREDIT_W{1'b0}}) +
               {{(CSH_FETCH_CREDIT_W-CSH_WEIGHT_W){1'b0}}, weight} + 1'b1;
      end
      credit_next = base - (used ? {{(CSH_FETCH_CREDIT_W-CSH_FETCH_N_W){1'b0}}, used_n} :
                                   {CSH_FETCH_CREDIT_W{1'b0}});
    end
  endfunction

  wire arb_high_pos = credit_positive(arb_high_credit_q);
  wire arb_medium_pos = credit_positive(arb_medium_credit_q);
  wire arb_low_pos = credit_positive(arb_low_credit_q);

  // A round ends once no backlogged class has credit left
  wire arb_refill = arb_wrr && (arb_high_live || arb_medium_live || arb_low_live) &&
                    !(arb_high_live && arb_high_pos) &&
                    !(arb_medium_live && arb_medium_pos) &&
                    !(arb_low_live && arb_low_pos);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_high_credit_q   <= {CSH_FETCH_CREDIT_W{1'b0}};
      arb_medium_credit_q <= {CSH_FETCH_CREDIT_W{1'b0}};
      arb_low_credit_q    <= {CSH_FETCH_CREDIT_W{1'b0}};
    end else if (arb_wrr) begin
      arb_high_credit_q   <= credit_next(arb_high_credit_q, arb_refill, arb_hpw, arb_used_high, arb_used_n);
      arb_medium_credit_q <= credit_next(arb_medium_credit_q, arb_refill, arb_mpw, arb_used_medium, arb_used_n);
      arb_low_credit_q    <= credit_next(arb_low_credit_q, arb_refill, arb_lpw, arb_used_low, arb_used_n);
    end
  end

  // ----------------------------------------------------------------------------
  // Class select
  // ----------------------------------------------------------------------------
  wire                  arb_use_all = !arb_wrr;
  wire                  arb_use_admin = arb_wrr && arb_cand[0];
  wire                  arb_use_urgent = arb_wrr && !arb_admin_hold && arb_urgent_any;
  wire                  arb_use_wrr = arb_wrr && !arb_admin_hold && !arb_urgent_hold && !arb_unclassed;
  wire                  arb_high_ok = arb_high_any && arb_high_pos;
  wire                  arb_medium_ok = arb_medium_any && arb_medium_pos;
  wire                  arb_low_ok = arb_low_any && arb_low_pos;
  wire                  arb_use_high = arb_use_wrr && arb_high_ok;
  wire                  arb_use_medium = arb_use_wrr && !arb_high_ok && arb_medium_ok;
  wire                  arb_use_low = arb_use_wrr && !arb_high_ok && !arb_medium_ok && arb_low_ok;

  // ----------------------------------------------------------------------------
  // Class arbiters
  // ----------------------------------------------------------------------------
  wire [NUM_QUEUES-1:0] arb_all_grant;
  wire [NUM_QUEUES-1:0] arb_urgent_grant;
  wire [NUM_QUEUES-1:0] arb_high_grant;
  wire [NUM_QUEUES-1:0] arb_medium_grant;
  wire [NUM_QUEUES-1:0] arb_low_grant;

  csh_rr_arb #(
    .NUM(NUM_QUEUES)
  ) u_all_arb (
    .clk       (clk),
    .rst_n     (rst_n),
    .arb_req   (arb_cand),
    .arb_grant (arb_all_grant),
    .arb_accept(arb_pick_accept && arb_use_all)
  );

  csh_rr_arb #(
    .NUM(NUM_QUEUES)
  ) u_urgent_arb (
    .clk       (clk),
    .rst_n     (rst_n),
    .arb_req   (arb_urgent_req),
    .arb_grant (arb_urgent_grant),
    .arb_accept(arb_pick_accept && arb_use_urgent)
  );

  csh_rr_arb #(
    .NUM(NUM_QUEUES)
  ) u_high_arb (
    .clk       (clk),
    .rst_n     (rst_n),
    .arb_req   (arb_high_req),
    .arb_grant (arb_high_grant),
    .arb_accept(arb_pick_accept && arb_use_high)
  );

  csh_rr_arb #(
    .NUM(NUM_QUEUES)
  ) u_medium_arb (
    .clk       (clk),
    .rst_n     (rst_n),
    .arb_req   (arb_medium_req),
    .arb_grant (arb_medium_grant),
    .arb_accept(arb_pick_accept && arb_use_medium)
  );

  csh_rr_arb #(
    .NUM(NUM_QUEUES)
  ) u_low_arb (
    .clk       (clk),
    .rst_n     (rst_n),
    .arb_req   (arb_low_req),
    .arb_grant (arb_low_grant),
    .arb_accept(arb_pick_accept && arb_use_low)
  );

  // ----------------------------------------------------------------------------
  // Pick
  // ----------------------------------------------------------------------------
  reg     [NUM_QUEUES-1:0] arb_grant;
  integer                  grant_index;

  always @(*) begin
    if (arb_use_all) begin
      arb_grant = arb_all_grant;
    end else if (arb_use_admin) begin
      arb_grant = {{(NUM_QUEUES - 1) {1'b0}}, 1'b1};
    end else if (arb_use_urgent) begin
      arb_grant = arb_urgent_grant;
    end else if (arb_use_high) begin
      arb_grant = arb_high_grant;
    end else if (arb_use_medium) begin
      arb_grant = arb_medium_grant;
    end else if (arb_use_low) begin
      arb_grant = arb_low_grant;
    end else begin
      arb_grant = {NUM_QUEUES{1'b0}};
    end
  end

  always @(*) begin
    arb_pick_qid = {CSH_QID_W{1'b0}};
    for (grant_index = 0; grant_index < NUM_QUEUES; grant_index = grant_index + 1) begin
      if (arb_grant[grant_index]) begin
        arb_pick_qid = grant_index[CSH_QID_W-1:0];
      end
    end
  end

  assign arb_pick_valid = arb_use_all ? (|arb_cand) :
                          (arb_use_admin || arb_use_urgent || arb_use_high || arb_use_medium || arb_use_low);

endmodule
