// Verdict handshake of the error monitor.
module lr_err_mon_checker
  import lr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic req,
    input logic ack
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

  ack_next_cycle :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rst_n && req && !ack |=> ack)
  else $error("verdict not acknowledged in the next cycle");

  ack_after_req :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ack |-> $past(req))
  else $error("verdict acknowledged without a request");

  ack_single_cycle :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ack |=> !ack)
  else $error("verdict acknowledge longer than one cycle");

endmodule

bind lr_err_mon lr_err_mon_checker u_lr_err_mon_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (verdict.req),
    .ack  (verdict.ack)
);
