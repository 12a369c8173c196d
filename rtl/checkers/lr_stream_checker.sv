// Handshake rules of a valid and ready stream.
module lr_stream_checker #(
    parameter int unsigned WIDTH = 64
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  // Checks start after the first reset, because a clock edge may come
  // before it in simulation, and stay off for the cycle after a flush,
  // because a flushed source may drop valid then.
  logic reset_seen;
  logic flush_past;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
    flush_past <= flush || !rst_n;
  end

  // HANDSHAKE
  valid_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush || flush_past) valid && !ready |=> valid)
  else $error("stream valid dropped before ready");

  data_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush || flush_past) valid && !ready |=> $stable(
      data
  ))
  else $error("stream data changed while waiting for ready");

  no_x_valid :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !$isunknown(valid))
  else $error("stream valid unknown");

endmodule
