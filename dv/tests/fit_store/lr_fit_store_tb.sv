// Flat-port wrapper of the fit window store and result table for the unit testbench.
module lr_fit_store_tb
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           job_start,
    input  logic                           job_active,
    input  logic                           job_halt,
    input  logic                           job_track,
    input  logic                           job_fit,
    input  logic [           POINTS_W-1:0] desc_points,
    input  logic [             FREQ_W-1:0] desc_step,
    input  logic [                   31:0] lo_freq,
    input  logic                           points_valid,
    input  logic                           points_ready,
    input  logic [$bits(norm_point_t)-1:0] points_data,
    input  logic [$bits(point_word_t)-1:0] point_word,
    output logic                           window_valid,
    input  logic                           window_ready,
    output logic [$bits(fit_window_t)-1:0] window,
    input  logic                           pass_start,
    input  logic                           pass_ends,
    output logic                           pass_valid,
    output logic [ $bits(fit_point_t)-1:0] pass_point,
    input  logic                           window_done,
    output logic                           busy,
    input  logic                           result_valid,
    input  logic [             SLOT_W-1:0] result_slot,
    input  logic [$bits(fit_result_t)-1:0] result,
    input  logic                           datapath_busy,
    output logic                           idle,
    input  logic [             SLOT_W-1:0] read_slot,
    output logic [$bits(fit_result_t)-1:0] read_result
);

  lr_job_if job ();
  lr_stream_if #(.T(norm_point_t)) points ();
  lr_fit_if results ();

  fit_window_t window_data;
  fit_point_t  pass_data;

  // JOB
  always_comb begin
    job.start       = job_start;
    job.active      = job_active;
    job.halt        = job_halt;
    job.abort       = 1'b0;
    job.done        = 1'b0;
    job.status      = DONE_OK;
    job.desc        = '0;
    job.desc.kind   = job_track ? JOB_TRACK : JOB_SEARCH;
    job.desc.fit    = job_fit;
    job.desc.points = desc_points;
    job.desc.step   = desc_step;
    job.cfg         = '0;
    job.cfg.lo_freq = lo_freq;
  end

  // STREAMS
  assign points.valid      = points_valid;
  assign points.ready      = points_ready;
  assign points.data       = points_data;
  assign window            = window_data;
  assign pass_point        = pass_data;
  assign idle              = results.idle;
  assign results.read_slot = read_slot;
  assign read_result       = results.read_result;

  lr_fit_store #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .job         (job.unit),
      .points      (points.monitor),
      .point_word  (point_word),
      .window_valid(window_valid),
      .window_ready(window_ready),
      .window      (window_data),
      .pass_start  (pass_start),
      .pass_ends   (pass_ends),
      .pass_valid  (pass_valid),
      .pass_point  (pass_data),
      .window_done (window_done),
      .busy        (busy)
  );

  lr_fit_results #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_results (
      .clk          (clk),
      .rst_n        (rst_n),
      .job          (job.unit),
      .result_valid (result_valid),
      .result_slot  (result_slot),
      .result       (result),
      .store_busy   (busy),
      .datapath_busy(datapath_busy),
      .results      (results.fitter)
  );

  // The unit's checker, bound here by hand because the datapath is played by the testbench
  lr_circle_fit_checker #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_checker (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (job_start),
      .active      (job_active),
      .halt        (job_halt),
      .fit_job     (job_track && job_fit),
      .points_take (points_valid && points_ready),
      .points_step (points.data.step),
      .points_slot (points.data.slot),
      .points_last (points.data.last),
      .window_valid(window_valid),
      .window_ready(window_ready),
      .window_data (window_data),
      .pass_start  (pass_start),
      .pass_ends   (pass_ends),
      .pass_valid  (pass_valid),
      .pass_point  (pass_data),
      .window_done (window_done),
      .result_valid(result_valid),
      .result_slot (result_slot),
      .idle        (idle),
      .bank_write  (u_store.ram_we),
      .bank_read   (u_store.ram_cs & ~u_store.ram_we)
  );

endmodule
