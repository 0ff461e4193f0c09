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
  arb_urgent,
  arb_high,
  arb_medium,
  arb_low,
  arb_wrr,
  arb_hpw,
  arb_mpw,
  arb_lpw,
  arb_pick_valid,
  arb_pick_qid,
  arb_pick_accept
);

`include "csh_params.vh"
`include "csh_msg.vh"
`include "csh_fetch_defs.vh"

  input  wire                             clk;
  input  wire                             rst_n;
  input  wire [NUM_QUEUES-1:0]            arb_cand;
  input  wire [NUM_QUEUES-1:0]            arb_urgent;
  input  wire [NUM_QUEUES-1:0]            arb_high;
  input  wire [NUM_QUEUES-1:0]            arb_medium;
  input  wire [NUM_QUEUES-1:0]            arb_low;
  input  wire                             arb_wrr;
  input  wire [CSH_WEIGHT_W-1:0]          arb_hpw;
  input  wire [CSH_WEIGHT_W-1:0]          arb_mpw;
  input  wire [CSH_WEIGHT_W-1:0]          arb_lpw;
  output wire                             arb_pick_valid;
  output reg  [CSH_QID_W-1:0]             arb_pick_qid;
  input  wire                             arb_pick_accept;

  // ----------------------------------------------------------------------------
  // Class requests
  // ----------------------------------------------------------------------------
  // The admin SQ is served ahead of every class and never counts in one
  wire [NUM_QUEUES-1:0] arb_io_mask = {{(NUM_QUEUES-1){1'b1}}, 1'b0};

  wire [NUM_QUEUES-1:0] arb_urgent_req = arb_cand & arb_urgent & arb_io_mask;
  wire [NUM_QUEUES-1:0] arb_high_req   = arb_cand & arb_high & arb_io_mask;
  wire [NUM_QUEUES-1:0] arb_medium_req = arb_cand & arb_medium & arb_io_mask;
  wire [NUM_QUEUES-1:0] arb_low_req    = arb_cand & arb_low & arb_io_mask;

  wire arb_admin_any  = arb_cand[0];
  wire arb_urgent_any = |arb_urgent_req;
  wire arb_high_any   = |arb_high_req;
  wire arb_medium_any = |arb_medium_req;
  wire arb_low_any    = |arb_low_req;

  // ----------------------------------------------------------------------------
  // Weighted class rotation
  // ----------------------------------------------------------------------------
  reg [CSH_FETCH_CLS_W-1:0]  arb_wrr_cls_q;
  reg [CSH_WEIGHT_W-1:0] arb_wrr_left_q;
  reg [CSH_FETCH_CLS_W-1:0]  arb_wrr_serve;
  reg                    arb_wrr_stay;

  wire arb_cls_any_high   = arb_high_any;
  wire arb_cls_any_medium = arb_medium_any;
  wire arb_cls_any_low    = arb_low_any;

  always @(*) begin
    arb_wrr_stay  = 1'b0;
    arb_wrr_serve = CSH_FETCH_CLS_HIGH;
    case (arb_wrr_cls_q)
      CSH_FETCH_CLS_HIGH: begin
        if (arb_cls_any_high && (arb_wrr_left_q != 0)) begin
          arb_wrr_serve = CSH_FETCH_CLS_HIGH;
          arb_wrr_stay  = 1'b1;
        end else if (arb_cls_any_medium) begin
          arb_wrr_serve = CSH_FETCH_CLS_MEDIUM;
        end else if (arb_cls_any_low) begin
          arb_wrr_serve = CSH_FETCH_CLS_LOW;
        end else begin
          arb_wrr_serve = CSH_FETCH_CLS_HIGH;
        end
      end
      CSH_FETCH_CLS_MEDIUM: begin
        if (arb_cls_any_medium && (arb_wrr_left_q != 0)) begin
          arb_wrr_serve = CSH_FETCH_CLS_MEDIUM;
          arb_wrr_stay  = 1'b1;
        end else if (arb_cls_any_low) begin
          arb_wrr_serve = CSH_FETCH_CLS_LOW;
        end else if (arb_cls_any_high) begin
          arb_wrr_serve = CSH_FETCH_CLS_HIGH;
        end else begin
          arb_wrr_serve = CSH_FETCH_CLS_MEDIUM;
        end
      end
      default: begin
        if (arb_cls_any_low && (arb_wrr_left_q != 0)) begin
          arb_wrr_serve = CSH_FETCH_CLS_LOW;
          arb_wrr_stay  = 1'b1;
        end else if (arb_cls_any_high) begin
          arb_wrr_serve = CSH_FETCH_CLS_HIGH;
        end else if (arb_cls_any_medium) begin
          arb_wrr_serve = CSH_FETCH_CLS_MEDIUM;
        end else begin
          arb_wrr_serve = CSH_FETCH_CLS_LOW;
        end
      end
    endcase
  end

  reg [CSH_WEIGHT_W-1:0] arb_wrr_weight;

  always @(*) begin
    case (arb_wrr_serve)
      CSH_FETCH_CLS_HIGH:   arb_wrr_weight = arb_hpw;
      CSH_FETCH_CLS_MEDIUM: arb_wrr_weight = arb_mpw;
      default:          arb_wrr_weight = arb_lpw;
    endcase
  end

  // ----------------------------------------------------------------------------
  // Class arbiters
  // ----------------------------------------------------------------------------
  wire [NUM_QUEUES-1:0] arb_all_grant;
  wire [NUM_QUEUES-1:0] arb_urgent_grant;
  wire [NUM_QUEUES-1:0] arb_high_grant;
  wire [NUM_QUEUES-1:0] arb_medium_grant;
  wire [NUM_QUEUES-1:0] arb_low_grant;

  wire arb_use_all    = !arb_wrr;
  wire arb_use_admin  = arb_wrr && arb_admin_any;
  wire arb_use_urgent = arb_wrr && !arb_admin_any && arb_urgent_any;
  wire arb_use_wrr    = arb_wrr && !arb_admin_any && !arb_urgent_any;
  wire arb_use_high   = arb_use_wrr && (arb_wrr_serve == CSH_FETCH_CLS_HIGH);
  wire arb_use_medium = arb_use_wrr && (arb_wrr_serve == CSH_FETCH_CLS_MEDIUM);
  wire arb_use_low    = arb_use_wrr && (arb_wrr_serve == CSH_FETCH_CLS_LOW);

  csh_rr_arb #(
    .NUM (NUM_QUEUES)
  ) u_all_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .arb_req    (arb_cand),
    .arb_grant  (arb_all_grant),
    .arb_accept (arb_pick_accept && arb_use_all)
  );

  csh_rr_arb #(
    .NUM (NUM_QUEUES)
  ) u_urgent_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .arb_req    (arb_urgent_req),
    .arb_grant  (arb_urgent_grant),
    .arb_accept (arb_pick_accept && arb_use_urgent)
  );

  csh_rr_arb #(
    .NUM (NUM_QUEUES)
  ) u_high_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .arb_req    (arb_high_req),
    .arb_grant  (arb_high_grant),
    .arb_accept (arb_pick_accept && arb_use_high)
  );

  csh_rr_arb #(
    .NUM (NUM_QUEUES)
  ) u_medium_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .arb_req    (arb_medium_req),
    .arb_grant  (arb_medium_grant),
    .arb_accept (arb_pick_accept && arb_use_medium)
  );

  csh_rr_arb #(
    .NUM (NUM_QUEUES)
  ) u_low_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .arb_req    (arb_low_req),
    .arb_grant  (arb_low_grant),
    .arb_accept (arb_pick_accept && arb_use_low)
  );

  // ----------------------------------------------------------------------------
  // Pick
  // ----------------------------------------------------------------------------
  reg [NUM_QUEUES-1:0] arb_grant;
  integer              grant_index;

  always @(*) begin
    if (arb_use_all) begin
      arb_grant = arb_all_grant;
    end else if (arb_use_admin) begin
      arb_grant = {{(NUM_QUEUES-1){1'b0}}, 1'b1};
    end else if (arb_use_urgent) begin
      arb_grant = arb_urgent_grant;
    end else if (arb_use_high) begin
      arb_grant = arb_high_grant;
    end else if (arb_use_medium) begin
      arb_grant = arb_medium_grant;
    end else begin
      arb_grant = arb_low_grant;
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

  assign arb_pick_valid = |arb_cand;

  // ----------------------------------------------------------------------------
  // Rotation state
  // ----------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_wrr_cls_q  <= CSH_FETCH_CLS_HIGH;
      arb_wrr_left_q <= {CSH_WEIGHT_W{1'b0}};
    end else if (arb_pick_accept && arb_use_wrr) begin
      arb_wrr_cls_q <= arb_wrr_serve;
      if (arb_wrr_stay) begin
        arb_wrr_left_q <= arb_wrr_left_q - 1'b1;
      end else begin
        arb_wrr_left_q <= arb_wrr_weight;
      end
    end
  end

endmodule
