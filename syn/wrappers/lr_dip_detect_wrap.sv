// Dip detector and candidate records with flat ports, for layout.
module lr_dip_detect_wrap
  import lr_pkg::*, lr_dip_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input  logic clk,
    input  logic rst_n,
    input  logic windows_on,
    output logic chain_done,

    input logic  job_start,
    input logic  job_active,
    input desc_t job_desc,
    input cfg_t  job_cfg,
    input logic  job_halt,

    input logic deriv_points_valid,
    output logic deriv_points_ready,
    input deriv_point_t deriv_points_data,

    output logic  cands_valid,
    output logic  cands_ready,
    output cand_t cands_data,

    output logic dip_records_valid,
    input logic dip_records_ready,
    output rec_beat_t dip_records_data
);

  // INTERFACES
  lr_job_if job_if ();
  lr_stream_if #(.T(deriv_point_t)) deriv_points_if ();
  lr_stream_if #(.T(cand_t)) cands_if ();
  lr_stream_if #(.T(rec_beat_t)) dip_records_if ();

  assign job_if.start = job_start;
  assign job_if.active = job_active;
  assign job_if.desc = job_desc;
  assign job_if.cfg = job_cfg;
  assign job_if.halt = job_halt;

  assign deriv_points_if.valid = deriv_points_valid;
  assign deriv_points_ready = deriv_points_if.ready;
  assign deriv_points_if.data = deriv_points_data;

  assign cands_valid = cands_if.valid;
  assign cands_ready = cands_if.ready;
  assign cands_data = cands_if.data;

  assign dip_records_valid = dip_records_if.valid;
  assign dip_records_if.ready = dip_records_ready;
  assign dip_records_data = dip_records_if.data;

  // DIP DETECTOR
  lr_dip_detect #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_dip_detect (
      .clk(clk),
      .rst_n(rst_n),
      .windows_on(windows_on),
      .job(job_if),
      .in(deriv_points_if),
      .cands(cands_if),
      .chain_done(chain_done)
  );

  // CANDIDATE RECORDS
  lr_cand_record u_cand_record (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_if),
      .cands(cands_if),
      .records(dip_records_if)
  );

endmodule
