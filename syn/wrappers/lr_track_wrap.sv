// Tracker with flat ports, for layout.
module lr_track_wrap
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic cand_overflow,
    input logic chain_done,
    input logic report_idle,
    input logic [23:0] report_head,
    output logic done,

    input logic  job_start,
    input logic  job_active,
    input desc_t job_desc,
    input cfg_t  job_cfg,
    input logic  job_halt,

    input logic  cands_valid,
    input logic  cands_ready,
    input cand_t cands_data,

    input logic   points_valid,
    input logic   points_ready,
    input point_t points_data,

    output logic window_valid,
    input logic window_ready,
    output window_t window_data,
    input logic window_windows_on,

    input tone_entry_t [NUM_SLOTS-1:0] tone_table_active,
    input logic [NUM_SLOTS-1:0] tone_table_pending,
    output logic tone_table_commit,
    output logic [SLOT_W-1:0] tone_table_commit_slot,
    output tone_entry_t tone_table_commit_entry,

    output logic records_valid,
    input logic records_ready,
    output rec_beat_t records_data,

    input logic fit_idle,
    output logic [SLOT_W-1:0] fit_read_slot,
    input fit_result_t fit_read_result
);

  // INTERFACES
  lr_job_if job_if ();
  lr_stream_if #(.T(cand_t)) cands_if ();
  lr_stream_if #(.T(point_t)) points_if ();
  lr_window_if window_if ();
  lr_tone_table_if #(.NUM_SLOTS(NUM_SLOTS)) tone_table_if ();
  lr_stream_if #(.T(rec_beat_t)) records_if ();
  lr_fit_if fit_if ();

  assign job_if.start = job_start;
  assign job_if.active = job_active;
  assign job_if.desc = job_desc;
  assign job_if.cfg = job_cfg;
  assign job_if.halt = job_halt;

  assign cands_if.valid = cands_valid;
  assign cands_if.ready = cands_ready;
  assign cands_if.data = cands_data;

  assign points_if.valid = points_valid;
  assign points_if.ready = points_ready;
  assign points_if.data = points_data;

  assign window_valid = window_if.valid;
  assign window_if.ready = window_ready;
  assign window_data = window_if.data;
  assign window_if.windows_on = window_windows_on;

  assign tone_table_if.active = tone_table_active;
  assign tone_table_if.pending = tone_table_pending;
  assign tone_table_commit = tone_table_if.commit;
  assign tone_table_commit_slot = tone_table_if.commit_slot;
  assign tone_table_commit_entry = tone_table_if.commit_entry;

  assign records_valid = records_if.valid;
  assign records_if.ready = records_ready;
  assign records_data = records_if.data;

  assign fit_if.idle = fit_idle;
  assign fit_read_slot = fit_if.read_slot;
  assign fit_if.read_result = fit_read_result;

  // TRACKER
  lr_track #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_track (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_if),
      .cands(cands_if),
      .points(points_if),
      .cand_overflow(cand_overflow),
      .chain_done(chain_done),
      .window(window_if),
      .tone_table(tone_table_if),
      .records(records_if),
      .fit(fit_if),
      .report_idle(report_idle),
      .report_head(report_head),
      .done(done)
  );

endmodule
