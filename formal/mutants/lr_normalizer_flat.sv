// Normalizer with every job and stream member on a flat port, for equivalence runs.
module lr_normalizer_flat
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        job_start,
    input  logic        job_active,
    input  logic        job_halt,
    input  desc_t       job_desc,
    input  cfg_t        job_cfg,
    input  logic        points_valid,
    output logic        points_ready,
    input  point_t      points_data,
    input  logic        ref_valid,
    output logic        ref_ready,
    input  point_word_t ref_data,
    output logic        out_valid,
    input  logic        out_ready,
    output norm_point_t out_data
);

  lr_job_if job ();
  lr_stream_if #(.T(point_t)) points ();
  lr_stream_if #(.T(point_word_t)) ref_entries ();
  lr_stream_if #(.T(norm_point_t)) out ();

  // JOB
  assign job.start         = job_start;
  assign job.active        = job_active;
  assign job.halt          = job_halt;
  assign job.desc          = job_desc;
  assign job.cfg           = job_cfg;
  assign job.abort         = 1'b0;
  assign job.done          = 1'b0;
  assign job.status        = done_status_e'(0);

  // STREAMS
  assign points.valid      = points_valid;
  assign points.data       = points_data;
  assign points_ready      = points.ready;
  assign ref_entries.valid = ref_valid;
  assign ref_entries.data  = ref_data;
  assign ref_ready         = ref_entries.ready;
  assign out_valid         = out.valid;
  assign out_data          = out.data;
  assign out.ready         = out_ready;

  lr_normalizer #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_normalizer (
      .clk        (clk),
      .rst_n      (rst_n),
      .job        (job),
      .points     (points),
      .ref_entries(ref_entries),
      .out        (out)
  );

endmodule
