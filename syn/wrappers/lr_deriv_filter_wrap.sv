// Derivative filter with flat ports, for layout.
module lr_deriv_filter_wrap
  import lr_pkg::*, lr_dip_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic windows_on,

    input logic  job_start,
    input logic  job_active,
    input desc_t job_desc,
    input cfg_t  job_cfg,
    input logic  job_halt,

    input logic filter_points_valid,
    output logic filter_points_ready,
    input norm_point_t filter_points_data,

    output logic deriv_points_valid,
    input logic deriv_points_ready,
    output deriv_point_t deriv_points_data
);

  // INTERFACES
  lr_job_if job_if ();
  lr_stream_if #(.T(norm_point_t)) filter_points_if ();
  lr_stream_if #(.T(deriv_point_t)) deriv_points_if ();

  assign job_if.start = job_start;
  assign job_if.active = job_active;
  assign job_if.desc = job_desc;
  assign job_if.cfg = job_cfg;
  assign job_if.halt = job_halt;

  assign filter_points_if.valid = filter_points_valid;
  assign filter_points_ready = filter_points_if.ready;
  assign filter_points_if.data = filter_points_data;

  assign deriv_points_valid = deriv_points_if.valid;
  assign deriv_points_if.ready = deriv_points_ready;
  assign deriv_points_data = deriv_points_if.data;

  // DERIVATIVE FILTER
  lr_deriv_filter #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_deriv_filter (
      .clk(clk),
      .rst_n(rst_n),
      .windows_on(windows_on),
      .job(job_if),
      .in(filter_points_if),
      .out(deriv_points_if)
  );

endmodule
