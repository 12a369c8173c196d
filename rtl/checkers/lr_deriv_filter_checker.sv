// Output handshake and queue credit of the derivative filter.
module lr_deriv_filter_checker
  import lr_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 10,
    parameter int unsigned COUNT_W   = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            halt,
    input logic                            out_valid,
    input logic                            out_ready,
    input logic [$bits(deriv_point_t)-1:0] out_data,
    input logic [             COUNT_W-1:0] reserved,
    input logic [             COUNT_W-1:0] queued,
    input logic                            queue_room,
    input logic                            push,
    input logic                            windows_on,
    input logic                            stitch_active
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

  // HANDSHAKE
  out_valid_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt)
      rst_n && out_valid && !out_ready && !halt |=> out_valid)
  else $error("derivative valid dropped before ready");

  out_data_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt)
      rst_n && out_valid && !out_ready && !halt |=> $stable(
      out_data
  ))
  else $error("derivative point changed while waiting");

  // CREDIT
  credit_bound :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt) reserved <= COUNT_W'(OUT_DEPTH))
  else $error("more points reserved than the output queue holds");

  credit_covers_queue :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt) queued <= reserved)
  else $error("output queue holds points nobody reserved");

  no_overflow :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt) push |-> queue_room)
  else $error("derivative output queue overflow");

  // RE-SEARCH WINDOWS
  // Window points must wait for the end of the sweep's stitch pass, or the
  // pass would lose its suppression rule halfway.
  windows_after_pass :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt) $rose(
      windows_on
  ) |-> !stitch_active)
  else $error("re-search windows began during a stitch pass");

endmodule

bind lr_deriv_filter lr_deriv_filter_checker #(
    .OUT_DEPTH(OUT_DEPTH),
    .COUNT_W  (OUT_COUNT_W)
) u_lr_deriv_filter_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .halt         (job.halt),
    .out_valid    (out.valid),
    .out_ready    (out.ready),
    .out_data     (out.data),
    .reserved     (reserved),
    .queued       (u_out_queue.count),
    .queue_room   (u_out_queue.in_ready),
    .push         (out_push),
    .windows_on   (windows_on),
    .stitch_active(stitch_active)
);
