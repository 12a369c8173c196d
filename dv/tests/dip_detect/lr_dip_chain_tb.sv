// Derivative filter, dip detector and record formatter chained for the unit testbench.
module lr_dip_chain_tb
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         job_start,
    input  logic                                         job_active,
    input  logic                                         job_halt,
    input  logic                                         windows_on,
    input  logic         [       FREQ_W-1:0]             desc_step,
    input  logic         [        TAG_W-1:0]             desc_tag,
    input  job_type_e                                    desc_kind,
    input  logic                                         desc_comb,
    input  logic         [     POINTS_W-1:0]             desc_points,
    input  logic         [    MAX_SLOTS-1:0]             desc_slot_mask,
    input  logic         [              3:0]             sg_half_taps,
    input  logic         [MAX_HALF_TAPS-1:0][COEF_W-1:0] sg_coef,
    input  logic         [      DERIV_W-1:0]             hysteresis,
    input  logic         [        MAG_W-1:0]             prominence,
    input  logic                                         thresh_mode,
    input  logic         [THRESH_MULT_W-1:0]             hyst_mult,
    input  logic         [THRESH_MULT_W-1:0]             prom_mult,
    input  logic                                         in_valid,
    output logic                                         in_ready,
    input  norm_point_t                                  in_data,
    output logic                                         deriv_valid,
    output logic                                         deriv_ready,
    output deriv_point_t                                 deriv_data,
    output logic                                         cand_valid,
    output logic                                         cand_ready,
    output cand_t                                        cand_data,
    output logic                                         rec_valid,
    input  logic                                         rec_ready,
    output rec_beat_t                                    rec_data,
    output logic                                         chain_done
);

  lr_job_if job ();
  lr_stream_if #(.T(norm_point_t)) points ();
  lr_stream_if #(.T(deriv_point_t)) derivs ();
  lr_stream_if #(.T(cand_t)) cands ();
  lr_stream_if #(.T(rec_beat_t)) records ();

  // JOB
  always_comb begin
    job.start            = job_start;
    job.active           = job_active;
    job.halt             = job_halt;
    job.abort            = 1'b0;
    job.desc             = '0;
    job.desc.kind        = desc_kind;
    job.desc.step        = desc_step;
    job.desc.tag         = desc_tag;
    job.desc.comb        = desc_comb;
    job.desc.points      = desc_points;
    job.desc.slot_mask   = desc_slot_mask;
    job.cfg              = '0;
    job.cfg.sg_half_taps = sg_half_taps;
    job.cfg.sg_coef      = sg_coef;
    job.cfg.hysteresis   = hysteresis;
    job.cfg.prominence   = prominence;
    job.cfg.thresh_mode  = thresh_mode;
    job.cfg.hyst_mult    = hyst_mult;
    job.cfg.prom_mult    = prom_mult;
  end

  // STREAMS
  assign points.valid  = in_valid;
  assign points.data   = in_data;
  assign in_ready      = points.ready;
  assign deriv_valid   = derivs.valid;
  assign deriv_ready   = derivs.ready;
  assign deriv_data    = derivs.data;
  assign cand_valid    = cands.valid;
  assign cand_ready    = cands.ready;
  assign cand_data     = cands.data;
  assign rec_valid     = records.valid;
  assign rec_data      = records.data;
  assign records.ready = rec_ready;

  lr_deriv_filter #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_filter (
      .clk       (clk),
      .rst_n     (rst_n),
      .windows_on(windows_on),
      .job       (job),
      .in        (points),
      .out       (derivs)
  );

  lr_dip_detect #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_detect (
      .clk       (clk),
      .rst_n     (rst_n),
      .windows_on(windows_on),
      .job       (job),
      .in        (derivs),
      .cands     (cands),
      .chain_done(chain_done)
  );

  lr_cand_record u_record (
      .clk    (clk),
      .rst_n  (rst_n),
      .job    (job),
      .cands  (cands),
      .records(records)
  );

endmodule
