// Normalizer and its output fork with flat ports, for layout.
module lr_normalizer_wrap
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,

    input logic  job_start,
    input logic  job_active,
    input desc_t job_desc,
    input cfg_t  job_cfg,
    input logic  job_halt,

    input  logic   points_valid,
    output logic   points_ready,
    input  point_t points_data,

    input logic ref_entries_valid,
    output logic ref_entries_ready,
    input point_word_t ref_entries_data,

    output logic norm_points_valid,
    output logic norm_points_ready,
    output norm_point_t norm_points_data,
    output point_word_t fit_word,

    output logic trace_points_valid,
    input logic trace_points_ready,
    output norm_point_t trace_points_data,

    output logic filter_points_valid,
    input logic filter_points_ready,
    output norm_point_t filter_points_data
);

  // INTERFACES
  lr_job_if job_if ();
  lr_stream_if #(.T(point_t)) points_if ();
  lr_stream_if #(.T(point_word_t)) ref_entries_if ();
  lr_stream_if #(.T(norm_point_t)) norm_points_if ();

  assign job_if.start = job_start;
  assign job_if.active = job_active;
  assign job_if.desc = job_desc;
  assign job_if.cfg = job_cfg;
  assign job_if.halt = job_halt;

  assign points_if.valid = points_valid;
  assign points_ready = points_if.ready;
  assign points_if.data = points_data;

  assign ref_entries_if.valid = ref_entries_valid;
  assign ref_entries_ready = ref_entries_if.ready;
  assign ref_entries_if.data = ref_entries_data;

  assign norm_points_valid = norm_points_if.valid;
  assign norm_points_ready = norm_points_if.ready;
  assign norm_points_data = norm_points_if.data;

  // NORMALIZER
  lr_normalizer #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_normalizer (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_if),
      .points(points_if),
      .ref_entries(ref_entries_if),
      .out(norm_points_if),
      .fit_word(fit_word)
  );

  // OUTPUT FORK
  lr_stream_fork #(
      .WIDTH($bits(norm_point_t))
  ) u_norm_fork (
      .clk(clk),
      .rst_n(rst_n),
      .flush(job_halt),
      .in_valid(norm_points_if.valid),
      .in_ready(norm_points_if.ready),
      .in_data(norm_points_if.data),
      .a_valid(trace_points_valid),
      .a_ready(trace_points_ready),
      .a_data(trace_points_data),
      .b_valid(filter_points_valid),
      .b_ready(filter_points_ready),
      .b_data(filter_points_data)
  );

endmodule
