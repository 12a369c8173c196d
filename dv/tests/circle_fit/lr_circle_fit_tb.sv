// Flat-port wrapper of the circle fitter for its unit testbench.
module lr_circle_fit_tb
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           job_start,
    input  logic                           job_active,
    input  logic                           job_halt,
    input  logic [                    1:0] job_kind,
    input  logic                           job_fit,
    input  logic [           POINTS_W-1:0] job_points,
    input  logic [             FREQ_W-1:0] job_first,
    input  logic [             FREQ_W-1:0] job_step,
    input  logic [                   31:0] lo_freq,
    input  logic [                   31:0] residual_limit,
    input  logic                           points_valid,
    input  logic                           points_ready,
    input  logic [$bits(norm_point_t)-1:0] points_data,
    input  logic [$bits(point_word_t)-1:0] point_word,
    input  logic [             SLOT_W-1:0] read_slot,
    output logic [$bits(fit_result_t)-1:0] read_result,
    output logic                           idle
);

  lr_job_if job ();
  lr_stream_if #(.T(norm_point_t)) points ();
  lr_fit_if results ();

  // JOB
  always_comb begin
    job.start                  = job_start;
    job.active                 = job_active;
    job.halt                   = job_halt;
    job.abort                  = 1'b0;
    job.done                   = 1'b0;
    job.status                 = DONE_OK;
    job.desc                   = '0;
    job.desc.kind              = job_type_e'(job_kind);
    job.desc.fit               = job_fit;
    job.desc.slot_mask         = '1;
    job.desc.points            = job_points;
    job.desc.start             = job_first;
    job.desc.step              = job_step;
    job.desc.dwell             = DWELL_W'(16);
    job.cfg                    = '0;
    job.cfg.lo_freq            = lo_freq;
    job.cfg.fit_residual_limit = residual_limit;
    job.cfg.retune_threshold   = 32'd1;
  end

  // POINTS AND RESULTS
  assign points.valid      = points_valid;
  assign points.ready      = points_ready;
  assign points.data       = points_data;
  assign results.read_slot = read_slot;
  assign read_result       = results.read_result;
  assign idle              = results.idle;

  lr_circle_fit #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .job       (job.unit),
      .points    (points.monitor),
      .point_word(point_word_t'(point_word)),
      .results   (results.fitter)
  );

endmodule
