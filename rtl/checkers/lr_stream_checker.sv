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

  // HANDSHAKE
  valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush) valid && !ready |=> valid)
  else $error("stream valid dropped before ready");

  data_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush) valid && !ready |=> $stable(data))
  else $error("stream data changed while waiting for ready");

  no_x_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("stream valid unknown");

endmodule
