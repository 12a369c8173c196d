// Assertions on the trace record packer.
module lr_trace_pack_checker
  import lr_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
          lr_job_if.unit                 job,
          lr_stream_if.sink              points,
    input logic                          windows_on,
          lr_stream_if.source            records,
    input logic                          enable,
    input logic               [SLOT_W:0] row_points,
    input logic                          row_open,
    input logic               [SLOT_W:0] row_count,
    input logic                          push,
    input logic                          out_ready,
    input rec_beat_t                     beat
);

  // Checks start after the first reset, which may follow a clock edge.
  // The initial value is for simulation only.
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

  // OUTPUT STREAM
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || job.halt)
                   rst_n && records.valid && !records.ready && !job.halt |=> job.halt || (records.valid && $stable(
      records.data
  )))
  else $error("trace record beat changed before it was taken");

  // ROWS
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || job.halt)
                   enable && points.valid |-> (row_points != '0) && (row_points <= (SLOT_W + 1)'(MAX_SLOTS)))
  else $error("trace row without points");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || job.halt)
                   windows_on |-> (row_points == (SLOT_W + 1)'(1)))
  else $error("re-search window row of more than one point");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || job.halt)
                   push && out_ready && row_open && (row_points != (SLOT_W + 1)'(1)) |->
                   (points.data.slot_pos == SLOT_W'(row_count)))
  else $error("points of a row out of slot-position order");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || job.halt)
                   push && out_ready && !row_open |->
                   (beat.data[7:0] == REC_TRACE) && (beat.data[15:8] == 8'(row_points) + 8'd1) && !beat.last)
  else $error("trace header with the wrong kind or length");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) row_count < row_points || !row_open)
  else $error("trace row longer than its slot count");

endmodule

bind lr_trace_pack lr_trace_pack_checker u_checker (.*);
