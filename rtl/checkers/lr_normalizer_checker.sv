// Handshake, credit and numeric-range rules of the normalizer.
module lr_normalizer_checker
  import lr_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 64,
    parameter int unsigned COUNT_W      = 7
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   active,
    input logic                                   start,
    input logic                                   halt,
    input logic                                   divide,
    input logic                                   points_valid,
    input logic                                   points_ready,
    input point_t                                 points_data,
    input logic                                   ref_valid,
    input logic                                   ref_ready,
    input logic                                   out_valid,
    input logic                                   out_ready,
    input norm_point_t                            out_data,
    input logic                                   trace_normalized,
    input point_word_t                            fit_word,
    input logic        [             COUNT_W-1:0] outstanding,
    input logic        [             COUNT_W-1:0] stored,
    input logic                                   read_pending,
    input logic                                   stage_ready,
    input logic                                   clamp,
    input logic                                   norm_zero,
    input logic        [              MANT_W-2:0] norm_mag_i,
    input logic        [              MANT_W-2:0] norm_mag_q,
    input logic                                   norm_valid,
    input logic                                   ram_read,
    input logic        [$clog2(BUFFER_DEPTH)-1:0] read_ptr,
    input logic                                   meta_write,
    input logic        [$clog2(BUFFER_DEPTH)-1:0] meta_ptr,
    input logic                                   result_write,
    input logic        [$clog2(BUFFER_DEPTH)-1:0] result_ptr
);

  // The clamp threshold square follows the configuration with five register
  // stages, so a point must not arrive sooner after the job starts.
  localparam int unsigned SETTLE_CYCLES = 5;
  localparam int unsigned CLAMP_CYCLES = 8;  // point taken to the divisor's clamp register

  // The checker ignores the simulator's random start state until a reset
  // has been applied. This initial value is for simulation only.
  logic reset_seen;
  logic checking;
  logic accept;
  logic pop;

  logic halt_past;
  logic reset_past;
  logic stream_checking;
  logic stream_flush;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
    halt_past  <= halt;
    reset_past <= !rst_n;
  end

  assign checking = rst_n && reset_seen;

  // A halt or reset is a one-cycle register output, gone by the time the
  // next cycle's check runs, so the stream rules also stay off in the cycle
  // after it, where valids may drop.
  assign stream_checking = checking && !reset_past;
  assign stream_flush = halt || halt_past;
  logic [2:0] since_start;
  logic [CLAMP_CYCLES-1:0] clamp_point;
  logic [CLAMP_CYCLES-1:0] clamp_divide;

  assign accept = points_valid && points_ready;
  assign pop    = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      since_start <= '0;
    end else if (since_start != 3'(SETTLE_CYCLES)) begin
      since_start <= since_start + 1'b1;
    end
  end

  // POINT AT THE DIVISOR
  // The divisor decides on every cycle, points or not, so its clamp output
  // is checked only with a point at its stage, against the divide bit that
  // the point was taken with. In the first cycles of a job it still shows
  // the previous job's divide bit applied to the last reference word, which
  // reaches no point.
  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      clamp_point <= '0;
    end else begin
      clamp_point <= {clamp_point[CLAMP_CYCLES-2:0], accept};
    end
    clamp_divide <= {clamp_divide[CLAMP_CYCLES-2:0], divide};
  end

  // STREAMS
  lr_stream_checker #(
      .WIDTH($bits(point_t))
  ) u_points (
      .clk  (clk),
      .rst_n(stream_checking),
      .flush(stream_flush),
      .valid(points_valid),
      .ready(points_ready),
      .data (points_data)
  );

  lr_stream_checker #(
      .WIDTH($bits(norm_point_t))
  ) u_out (
      .clk  (clk),
      .rst_n(stream_checking),
      .flush(stream_flush),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_data)
  );

  // JOIN
  reference_with_point :
  assert property (@(posedge clk) disable iff (!checking || halt) (ref_valid && ref_ready) |-> (accept && divide))
  else $error("reference entry taken without a point");

  point_with_reference :
  assert property (@(posedge clk) disable iff (!checking || halt) (accept && divide) |-> (ref_valid && ref_ready))
  else $error("point taken without its reference entry");

  accept_only_in_job :
  assert property (@(posedge clk) disable iff (!checking) accept |-> (active && !halt))
  else $error("point taken outside a job");

  settled_before_first_point :
  assert property (@(posedge clk) disable iff (!checking || halt) accept |-> (since_start == 3'(SETTLE_CYCLES)))
  else $error("point arrived before the clamp threshold settled");

  // CREDIT
  credit_bound :
  assert property (@(posedge clk) disable iff (!checking) outstanding <= COUNT_W'(BUFFER_DEPTH))
  else $error("more points in flight than buffer entries");

  stored_within_credit :
  assert property (@(posedge clk) disable iff (!checking) stored <= outstanding)
  else $error("buffer holds more results than points in flight");

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!checking) pop |-> (outstanding != '0))
  else $error("point handed out that was never taken");

  stage_never_full :
  assert property (@(posedge clk) disable iff (!checking || halt) read_pending |-> stage_ready)
  else $error("output stage overflow");

  meta_read_write_apart :
  assert property (@(posedge clk) disable iff (!checking) !(ram_read && meta_write && read_ptr == meta_ptr))
  else $error("metadata word read and written in one cycle");

  result_read_write_apart :
  assert property (@(posedge clk) disable iff (!checking) !(ram_read && result_write && read_ptr == result_ptr))
  else $error("result word read and written in one cycle");

  result_has_credit :
  assert property (@(posedge clk) disable iff (!checking || halt) result_write |-> (outstanding != '0))
  else $error("result without a point in flight");

  // NUMERIC RANGE
  clamp_only_when_dividing :
  assert property (@(posedge clk) disable iff (!checking)
      (clamp_point[CLAMP_CYCLES-1] && clamp) |-> clamp_divide[CLAMP_CYCLES-1])
  else $error("clamp flag without division");

  renormalized :
  assert property (@(posedge clk) disable iff (!checking || halt)
      (norm_valid && !norm_zero) |-> ((norm_mag_i | norm_mag_q) >> (MANT_W - 2)) == 1)
  else $error("nonzero result not normalized to [2^22, 2^23)");

  // FIT WORD
  fit_word_is_trace_word :
  assert property (@(posedge clk) disable iff (!checking || halt)
      (out_valid && trace_normalized) |-> (fit_word == out_data.word))
  else $error("fit word differs from the normalized trace word");

  fit_word_flags :
  assert property (@(posedge clk) disable iff (!checking || halt)
      out_valid |-> (fit_word.flags == out_data.word.flags))
  else $error("fit word flags differ from the output point's flags");

endmodule

bind lr_normalizer lr_normalizer_checker #(
    .BUFFER_DEPTH(BUFFER_DEPTH),
    .COUNT_W     ($clog2(BUFFER_DEPTH + 1))
) u_lr_normalizer_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .active          (job.active),
    .start           (job.start),
    .halt            (job.halt),
    .divide          (job.desc.divide),
    .points_valid    (points.valid),
    .points_ready    (points.ready),
    .points_data     (points.data),
    .ref_valid       (ref_entries.valid),
    .ref_ready       (ref_entries.ready),
    .out_valid       (out.valid),
    .out_ready       (out.ready),
    .out_data        (out.data),
    .trace_normalized(job.desc.trace_normalized),
    .fit_word        (fit_word),
    .outstanding     (u_buffer.outstanding),
    .stored          (u_buffer.stored),
    .read_pending    (u_buffer.read_pending),
    .stage_ready     (u_buffer.stage_ready),
    .clamp           (u_divisor.clamp),
    .norm_zero       (norm_zero),
    .norm_mag_i      (norm_mag_i),
    .norm_mag_q      (norm_mag_q),
    .norm_valid      (valid_pipe[17]),
    .ram_read        (u_buffer.read),
    .read_ptr        (u_buffer.read_ptr),
    .meta_write      (u_buffer.meta_write),
    .meta_ptr        (u_buffer.meta_ptr),
    .result_write    (u_buffer.result_write),
    .result_ptr      (u_buffer.result_ptr)
);
