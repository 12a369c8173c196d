// Divider alignment and output handshake of the dip detector's candidate stage.
module lr_dip_cand_out_checker
  import lr_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 4,
    parameter int unsigned OUT_COUNT_W = 3
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     flush,
    input logic                     issue,
    input logic [  OUT_COUNT_W-1:0] body_count,
    input logic                     frac_valid,
    input logic                     left_valid,
    input logic                     right_valid,
    input logic                     cands_valid,
    input logic                     cands_ready,
    input logic [$bits(cand_t)-1:0] cands_data
);

  // Checks start after the first reset, because a clock edge may come before
  // it in simulation and the state is random until then.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Properties that compare two cycles also sample rst_n, so that no attempt
  // compares a cycle before a reset with one after it. The disable covers only
  // the cycles with rst_n low, and a reset may be a single cycle.

  // QUEUES AND DIVIDERS
  body_room :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush) issue |-> body_count < OUT_COUNT_W'(OUT_DEPTH))
  else $error("candidate body queue overflow");

  dividers_aligned :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush)
      left_valid == frac_valid && right_valid == frac_valid)
  else $error("divider outputs out of step");

  quotient_has_body :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush) frac_valid |-> body_count != '0)
  else $error("quotient without a waiting body");

  // OUTPUT HANDSHAKE
  cands_valid_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush)
      rst_n && cands_valid && !cands_ready && !flush |=> cands_valid)
  else $error("candidate valid dropped before ready");

  cands_data_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush)
      rst_n && cands_valid && !cands_ready && !flush |=> $stable(
      cands_data
  ))
  else $error("candidate changed while waiting");

endmodule

bind lr_dip_cand_out lr_dip_cand_out_checker #(
    .OUT_DEPTH   (OUT_DEPTH),
    .OUT_COUNT_W(OUT_COUNT_W)
) u_lr_dip_cand_out_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .issue        (issue),
    .body_count   (body_count),
    .frac_valid   (frac_valid),
    .left_valid   (left_valid),
    .right_valid  (right_valid),
    .cands_valid  (cands.valid),
    .cands_ready  (cands.ready),
    .cands_data   (cands.data)
);
