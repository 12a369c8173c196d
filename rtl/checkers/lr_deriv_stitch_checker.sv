// Head window port use and pass framing of the stitch source.
module lr_deriv_stitch_checker (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic head_write,
    input logic head_read,
    input logic live_accept,
    input logic active,
    input logic out_valid,
    input logic out_accept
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

  // HEAD WINDOW
  single_port :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush) !(head_write && head_read))
  else $error("head window written and read in one cycle");

  // PASS
  no_live_during_pass :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush) active |-> !live_accept)
  else $error("live point taken during a stitch pass");

  offer_only_in_pass :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush) out_valid |-> active)
  else $error("stitch point offered outside a pass");

  accept_only_offered :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush) out_accept |-> out_valid)
  else $error("stitch point taken that was not offered");

endmodule

bind lr_deriv_stitch lr_deriv_stitch_checker u_lr_deriv_stitch_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .head_write (head_write),
    .head_read  (head_read),
    .live_accept(live_accept),
    .active     (active),
    .out_valid  (out_valid),
    .out_accept (out_accept)
);
