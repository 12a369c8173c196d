// Flat-port wrapper of the normalizer for the unit testbench.
module lr_normalizer_tb
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           job_start,
    input  logic                           job_active,
    input  logic                           job_halt,
    input  logic                           divide,
    input  logic                           trace_normalized,
    input  logic [                   23:0] delay,
    input  logic [             MANT_W-1:0] clamp_mant,
    input  logic [              EXP_W-1:0] clamp_exp,
    input  logic [              EXP_W-1:0] mag_shift,
    input  logic                           points_valid,
    output logic                           points_ready,
    input  logic [     $bits(point_t)-1:0] points_data,
    input  logic                           ref_valid,
    output logic                           ref_ready,
    input  logic [$bits(point_word_t)-1:0] ref_data,
    output logic                           out_valid,
    input  logic                           out_ready,
    output logic [$bits(norm_point_t)-1:0] out_data,
    output logic [$bits(point_word_t)-1:0] fit_word
);

  lr_job_if job ();
  lr_stream_if #(.T(point_t)) points ();
  lr_stream_if #(.T(point_word_t)) ref_entries ();
  lr_stream_if #(.T(norm_point_t)) out ();

  // JOB
  always_comb begin
    job.start                 = job_start;
    job.active                = job_active;
    job.halt                  = job_halt;
    job.abort                 = 1'b0;
    job.done                  = 1'b0;
    job.status                = DONE_OK;
    job.desc                  = '0;
    job.desc.kind             = JOB_SEARCH;
    job.desc.divide           = divide;
    job.desc.trace_normalized = trace_normalized;
    job.cfg                   = '0;
    job.cfg.delay             = delay;
    job.cfg.clamp_mant        = clamp_mant;
    job.cfg.clamp_exp         = clamp_exp;
    job.cfg.mag_shift         = mag_shift;
  end

  // STREAMS
  assign points.valid      = points_valid;
  assign points.data       = points_data;
  assign points_ready      = points.ready;
  assign ref_entries.valid = ref_valid;
  assign ref_entries.data  = ref_data;
  assign ref_ready         = ref_entries.ready;
  assign out_valid         = out.valid;
  assign out.ready         = out_ready;
  assign out_data          = out.data;

  lr_normalizer #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .job        (job.unit),
      .points     (points.sink),
      .ref_entries(ref_entries.sink),
      .out        (out.source),
      .fit_word   (fit_word)
  );

endmodule
