// Handshake, drain and commit checkers between the units of the top level.

bind lr_vna_top lr_stream_checker #(
    .WIDTH($bits(lr_pkg::dump_t))
) u_dump_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(sweep_job.halt),
    .valid(dump.valid),
    .ready(dump.ready),
    .data (dump.data)
);

bind lr_vna_top lr_stream_checker #(
    .WIDTH($bits(lr_pkg::point_t))
) u_points_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(sweep_job.halt),
    .valid(points.valid),
    .ready(points.ready),
    .data (points.data)
);

bind lr_vna_top lr_stream_checker #(
    .WIDTH($bits(lr_pkg::ref_plan_t))
) u_ref_plan_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(sweep_job.halt),
    .valid(ref_plan.valid),
    .ready(ref_plan.ready),
    .data (ref_plan.data)
);

bind lr_vna_top lr_stream_checker #(
    .WIDTH($bits(lr_pkg::point_word_t))
) u_ref_entries_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(sweep_job.halt),
    .valid(ref_entries.valid),
    .ready(ref_entries.ready),
    .data (ref_entries.data)
);

bind lr_vna_top lr_stream_checker #(
    .WIDTH($bits(lr_pkg::norm_point_t))
) u_norm_points_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(sweep_job.halt),
    .valid(norm_points.valid),
    .ready(norm_points.ready),
    .data (norm_points.data)
);

bind lr_vna_top lr_stream_checker #(
    .WIDTH($bits(lr_pkg::norm_point_t))
) u_trace_points_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(sweep_job.halt),
    .valid(trace_points.valid),
    .ready(trace_points.ready),
    .data (trace_points.data)
);

bind lr_vna_top lr_stream_checker #(
    .WIDTH($bits(lr_pkg::norm_point_t))
) u_filter_points_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(sweep_job.halt),
    .valid(filter_points.valid),
    .ready(filter_points.ready),
    .data (filter_points.data)
);

bind lr_vna_top lr_stream_checker #(
    .WIDTH($bits(lr_pkg::deriv_point_t))
) u_deriv_points_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(sweep_job.halt),
    .valid(deriv_points.valid),
    .ready(deriv_points.ready),
    .data (deriv_points.data)
);

bind lr_vna_top lr_stream_checker #(
    .WIDTH($bits(lr_pkg::cand_t))
) u_cands_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(sweep_job.halt),
    .valid(cands.valid),
    .ready(cands.ready),
    .data (cands.data)
);

bind lr_vna_top lr_stream_checker #(
    .WIDTH($bits(lr_pkg::rec_beat_t))
) u_seg_records_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(sweep_job.halt),
    .valid(seg_records.valid),
    .ready(seg_records.ready),
    .data (seg_records.data)
);

bind lr_vna_top lr_stream_checker #(
    .WIDTH($bits(lr_pkg::rec_beat_t))
) u_dip_records_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(sweep_job.halt),
    .valid(dip_records.valid),
    .ready(dip_records.ready),
    .data (dip_records.data)
);

bind lr_vna_top lr_stream_checker #(
    .WIDTH($bits(lr_pkg::rec_beat_t))
) u_sweep_end_records_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(sweep_job.halt),
    .valid(sweep_end_records.valid),
    .ready(sweep_end_records.ready),
    .data (sweep_end_records.data)
);

bind lr_vna_top lr_stream_checker #(
    .WIDTH($bits(lr_pkg::rec_beat_t))
) u_pulse_end_records_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(pulse_job.halt),
    .valid(pulse_end_records.valid),
    .ready(pulse_end_records.ready),
    .data (pulse_end_records.data)
);

bind lr_vna_top lr_stream_checker #(
    .WIDTH($bits(lr_pkg::rec_beat_t))
) u_trace_records_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(sweep_job.halt),
    .valid(trace_records.valid),
    .ready(trace_records.ready),
    .data (trace_records.data)
);

bind lr_vna_top lr_stream_checker #(
    .WIDTH($bits(lr_pkg::rec_beat_t))
) u_report_records_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(sweep_job.halt),
    .valid(report_records.valid),
    .ready(report_records.ready),
    .data (report_records.data)
);

// SWEEP-SIDE COMMITS AND FIT RECORDS
// A tone table commit of a sweep-side job, an assignment or a retune, never
// lands after that job's done, nor after the next sweep-side start. No FIT
// record reaches the report ring after the job's done, and the fit is idle
// when the job ends.
module lr_vna_top_checker
  import lr_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      start,
    input logic      halt,
    input logic      done,
    input logic      assign_commit,
    input logic      track_commit,
    input logic      assign_idle,
    input logic      fit_idle,
    input logic      report_valid,
    input logic      report_ready,
    input rec_beat_t report_data
);

  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // From the cycle after done up to the next start
  logic ended;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      ended <= 1'b0;
    end else if (done) begin
      ended <= 1'b1;
    end
  end

  no_commit_after_done :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ended |-> !assign_commit && !track_commit)
  else $error("sweep-side tone table commit after the job's done");

  // The tracker drops its state when its job is no longer active, so only
  // the assigner's committer could carry a commit past the next start.
  no_commit_after_next_start :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) start |-> assign_idle)
  else $error("sweep-side job started while the assigner could still commit");

  // The record merger drops its beats at a halt, so the next beat is a header.
  logic      at_header;
  rec_type_e report_kind;

  assign report_kind = rec_type_e'(report_data.data[7:0]);

  always @(posedge clk) begin
    if (!rst_n || halt) begin
      at_header <= 1'b1;
    end else if (report_valid && report_ready) begin
      at_header <= report_data.last;
    end
  end

  no_fit_record_after_done :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt)
      ended && report_valid && at_header |-> (report_kind != REC_FIT))
  else $error("FIT record on the report ring after the sweep job's done");

  fit_idle_at_done :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) done |-> fit_idle)
  else $error("sweep-side job ended while a window was still being fitted");

endmodule

bind lr_vna_top lr_vna_top_checker u_sweep_commit_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (sweep_job.start),
    .halt         (sweep_job.halt),
    .done         (sweep_job.done),
    .assign_commit(assign_table.commit),
    .track_commit (track_table.commit),
    .assign_idle  (assign_idle),
    .fit_idle     (fit.idle),
    .report_valid (report_records.valid),
    .report_ready (report_records.ready),
    .report_data  (report_records.data)
);

// DRAIN BOUNDS
// Units whose drain the error monitor covers by its 16-cycle guard, each
// with the cycles it may still act after the halt cycle.
bind lr_vna_top lr_drain_checker #(
    .BOUND(0),
    .UNIT ("sample path")
) u_sample_path_drain (
    .clk  (clk),
    .rst_n(rst_n),
    .halt (sweep_job.halt),
    .start(sweep_job.start),
    .busy (dump.valid)
);

bind lr_vna_top lr_drain_checker #(
    .BOUND(0),
    .UNIT ("sweep sequencer")
) u_sweep_seq_drain (
    .clk  (clk),
    .rst_n(rst_n),
    .halt (sweep_job.halt),
    .start(sweep_job.start),
    .busy (points.valid || seg_records.valid || ref_plan.valid || seg_verdict.req)
);

bind lr_vna_top lr_drain_checker #(
    .BOUND(0),
    .UNIT ("normalizer")
) u_normalizer_drain (
    .clk  (clk),
    .rst_n(rst_n),
    .halt (sweep_job.halt),
    .start(sweep_job.start),
    .busy (norm_points.valid || trace_points.valid || filter_points.valid)
);

bind lr_vna_top lr_drain_checker #(
    .BOUND(0),
    .UNIT ("derivative filter")
) u_deriv_filter_drain (
    .clk  (clk),
    .rst_n(rst_n),
    .halt (sweep_job.halt),
    .start(sweep_job.start),
    .busy (deriv_points.valid)
);

bind lr_vna_top lr_drain_checker #(
    .BOUND(0),
    .UNIT ("dip detector")
) u_dip_detect_drain (
    .clk  (clk),
    .rst_n(rst_n),
    .halt (sweep_job.halt),
    .start(sweep_job.start),
    .busy (cands.valid || dip_chain_done)
);

bind lr_vna_top lr_drain_checker #(
    .BOUND(0),
    .UNIT ("tracker")
) u_track_drain (
    .clk  (clk),
    .rst_n(rst_n),
    .halt (sweep_job.halt),
    .start(sweep_job.start),
    .busy (track_table.commit || track_records.valid || track_windows.valid || track_done)
);

bind lr_vna_top lr_drain_checker #(
    .BOUND(0),
    .UNIT ("bin assigner records")
) u_bin_assign_drain (
    .clk  (clk),
    .rst_n(rst_n),
    .halt (sweep_job.halt),
    .start(sweep_job.start),
    .busy (assign_records.valid || research_windows.valid || assign_done)
);

bind lr_vna_top lr_drain_checker #(
    .BOUND(0),
    .UNIT ("sweep record units")
) u_sweep_records_drain (
    .clk  (clk),
    .rst_n(rst_n),
    .halt (sweep_job.halt),
    .start(sweep_job.start),
    .busy (dip_records.valid || trace_records.valid)
);

bind lr_vna_top lr_drain_checker #(
    .BOUND(0),
    .UNIT ("reference reads")
) u_ref_read_drain (
    .clk  (clk),
    .rst_n(rst_n),
    .halt (sweep_job.halt),
    .start(sweep_job.start),
    .busy (ref_entries.valid)
);

bind lr_vna_top lr_drain_checker #(
    .BOUND(0),
    .UNIT ("feedback sequencer")
) u_fb_seq_drain (
    .clk  (clk),
    .rst_n(rst_n),
    .halt (pulse_job.halt),
    .start(pulse_job.start),
    .busy (pulse_cmd.play || pulse_cmd.acquire || pulse_chain_done)
);

bind lr_vna_top lr_drain_checker #(
    .BOUND(0),
    .UNIT ("readout engine")
) u_readout_drain (
    .clk  (clk),
    .rst_n(rst_n),
    .halt (pulse_job.halt),
    .start(pulse_job.start),
    .busy (shot_records.valid || pulse_cmd.result_valid)
);
