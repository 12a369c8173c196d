// No sweep point leaves after the one that ends the sweep or pass, until a window is taken.
module lr_sweep_seq_end_props
  import lr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic halt,
    input logic points_valid,
    input logic points_ready,
    input logic sweep_last,
    input logic window_take
);

  logic ended;
  logic taken;  // a window was taken before the end it waits for

  always_ff @(posedge clk) begin
    if (!rst_n || start || halt) begin
      ended <= 1'b0;
      taken <= 1'b0;
    end else if (points_valid && points_ready && sweep_last) begin
      ended <= !(taken || window_take);
      taken <= 1'b0;
    end else if (window_take) begin
      ended <= 1'b0;
      taken <= 1'b1;
    end
  end

  // Checks start after the first reset, which may follow a clock edge.
  // The initial value is for simulation only.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // END OF SWEEP
  nothing_after_end :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || start || halt)
      ended |-> !points_valid)
  else $error("sweep point offered after the last point of the sweep");

endmodule

bind lr_sweep_seq lr_sweep_seq_end_props u_lr_sweep_seq_end_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (job.start),
    .halt        (job.halt),
    .points_valid(points.valid),
    .points_ready(points.ready),
    .sweep_last  (points.data.sweep_last),
    .window_take (window.valid && window.ready)
);
