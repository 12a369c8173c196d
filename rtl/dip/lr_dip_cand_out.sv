// Crossing and edge fractions and candidate assembly of the dip detector.
module lr_dip_cand_out
  import lr_pkg::*;
  import lr_dip_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               in_valid,
    output logic               in_ready,
    input  decision_t          decision,
           lr_stream_if.source cands,
    output logic               busy
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // DIVIDE ISSUE
  logic body_ready;
  logic issue;

  assign issue    = in_valid && body_ready;
  assign in_ready = issue;

  // Depth and prominence are formed at the issue so the queue stays narrow.
  body_t issue_body;

  always_comb begin
    issue_body.freq = decision.freq;
    issue_body.step = decision.step;
    issue_body.slot = decision.slot;
    issue_body.depth = depth_of(decision.left_max, decision.right_max, decision.min_mag);
    issue_body.prominence = prominence_of(decision.left_max, decision.right_max, decision.min_mag);
    issue_body.left_k = decision.left_k;
    issue_body.right_r = decision.right_r;
    issue_body.edge_candidate = decision.edge_candidate;
    issue_body.unreliable = decision.unreliable;
    issue_body.stitched = decision.stitched;
    issue_body.noise = decision.noise;
  end

  logic  frac_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  left_valid;  // same timing as frac_valid, checked by the bound checker
  logic  right_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  quot_t quot_in;

  lr_dip_divider #(
      .WIDTH (DERIV_W),
      .QUOT_W(FRAC_W)
  ) u_frac_divider (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_valid   (issue),
      .numerator  (decision.frac_num),
      .denominator(decision.frac_den),
      .out_valid  (frac_valid),
      .quotient   (quot_in.frac)
  );

  lr_dip_divider #(
      .WIDTH     (MAG_W),
      .QUOT_W    (EDGE_FRAC_W),
      .PAD_STAGES(FRAC_W - EDGE_FRAC_W)
  ) u_left_divider (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_valid   (issue),
      .numerator  (decision.left_num),
      .denominator(decision.left_den),
      .out_valid  (left_valid),
      .quotient   (quot_in.left_frac)
  );

  lr_dip_divider #(
      .WIDTH     (MAG_W),
      .QUOT_W    (EDGE_FRAC_W),
      .PAD_STAGES(FRAC_W - EDGE_FRAC_W)
  ) u_right_divider (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_valid   (issue),
      .numerator  (decision.right_num),
      .denominator(decision.right_den),
      .out_valid  (right_valid),
      .quotient   (quot_in.right_frac)
  );

  // OUTPUT
  // Bodies wait in their own queue from the issue on; the quotients arrive a
  // fixed time later in the same order, so the body queue bounds what is in flight.
  body_t                           body_head;
  quot_t                           quot_head;
  logic                            body_valid;
  logic                            quot_valid;
  logic  [$clog2(OUT_DEPTH+1)-1:0] body_count;
  logic                            cand_pop;

  assign body_ready = (body_count != OUT_COUNT_W'(OUT_DEPTH));
  assign cand_pop   = cands.valid && cands.ready;

  // Both queues are bounded by the body count at the issue, so their own ready
  // outputs are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  lr_fifo #(
      .WIDTH($bits(body_t)),
      .DEPTH(OUT_DEPTH)
  ) u_body_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (issue),
      .in_ready (),
      .in_data  (issue_body),
      .out_valid(body_valid),
      .out_ready(cand_pop),
      .out_data (body_head),
      .count    (body_count)
  );

  lr_fifo #(
      .WIDTH($bits(quot_t)),
      .DEPTH(OUT_DEPTH)
  ) u_quot_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (frac_valid),
      .in_ready (),
      .in_data  (quot_in),
      .out_valid(quot_valid),
      .out_ready(cand_pop),
      .out_data (quot_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Width in sixteenths of a step from the left edge (c-k+fl) to the right edge (c+r-1+fr)
  logic signed [11:0] width_sixteenths;
  cand_t              cand;

  assign width_sixteenths = $signed(
      {2'b0, body_head.right_r + body_head.left_k - 1'b1, 4'b0}
  ) + $signed(
      {8'b0, quot_head.right_frac}
  ) - $signed(
      {8'b0, quot_head.left_frac}
  );

  always_comb begin
    cand                      = '0;
    cand.freq                 = body_head.freq;
    cand.frac                 = quot_head.frac;
    cand.depth                = body_head.depth;
    cand.prominence           = body_head.prominence;
    cand.width                = width_sixteenths[11] ? '0 : 16'(width_sixteenths);
    cand.step                 = body_head.step;
    cand.slot                 = body_head.slot;
    cand.flags.edge_candidate = body_head.edge_candidate;
    cand.flags.unreliable     = body_head.unreliable;
    cand.flags.stitched       = body_head.stitched;
    cand.noise                = body_head.noise;
  end

  assign cands.valid = quot_valid;
  assign cands.data = cand;

  assign busy = body_valid;

endmodule
