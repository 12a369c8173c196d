// Occupancy rules of the flop FIFO.
module lr_fifo_checker #(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [COUNT_W-1:0] count
);

  // Checks start after the first reset, which may follow a clock edge.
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

  // OCCUPANCY
  count_bounded :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) count <= COUNT_W'(DEPTH))
  else $error("fifo count above depth");

  count_tracks_handshakes :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush) ##1 !$past(
      flush || !rst_n
  ) |-> count == $past(
      count
  ) + COUNT_W'($past(
      in_valid && in_ready
  )) - COUNT_W'($past(
      out_valid && out_ready
  )))
  else $error("fifo count does not follow pushes and pops");

  full_refuses :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) count == COUNT_W'(DEPTH) |-> !in_ready)
  else $error("fifo ready while full");

  empty_is_invalid :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) count == '0 |-> !out_valid)
  else $error("fifo valid while empty");

endmodule

bind lr_fifo lr_fifo_checker #(
    .DEPTH(DEPTH)
) u_lr_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count    (count)
);
