// Handshake checkers on every stream between the units of the top level.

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
