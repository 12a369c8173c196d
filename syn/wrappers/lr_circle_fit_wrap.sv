// Circle fitter with flat ports, for layout.
module lr_circle_fit_wrap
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

    input logic        points_valid,
    input logic        points_ready,
    input norm_point_t points_data,

    input point_word_t point_word,

    output logic results_idle,
    input logic [SLOT_W-1:0] results_read_slot,
    output fit_result_t results_read_result
);

  // INTERFACES
  lr_job_if job_if ();
  lr_stream_if #(.T(norm_point_t)) points_if ();
  lr_fit_if results_if ();

  assign job_if.start = job_start;
  assign job_if.active = job_active;
  assign job_if.desc = job_desc;
  assign job_if.cfg = job_cfg;
  assign job_if.halt = job_halt;

  assign points_if.valid = points_valid;
  assign points_if.ready = points_ready;
  assign points_if.data = points_data;

  assign results_idle = results_if.idle;
  assign results_if.read_slot = results_read_slot;
  assign results_read_result = results_if.read_result;

  // CIRCLE FIT
  lr_circle_fit #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_circle_fit (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_if),
      .points(points_if),
      .point_word(point_word),
      .results(results_if)
  );

endmodule
