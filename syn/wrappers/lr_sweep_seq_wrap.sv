// Sweep sequencer with flat ports, for layout.
module lr_sweep_seq_wrap
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned LANES = 4
) (
    input  logic clk,
    input  logic rst_n,
    input  logic lo_locked,
    output logic desc_error,

    input logic  job_start,
    input logic  job_active,
    input desc_t job_desc,
    input cfg_t  job_cfg,
    input logic  job_halt,

    output logic [NUM_SLOTS-1:0] tone_on,
    output logic [NUM_SLOTS-1:0][FREQ_W-1:0] tone_freq,
    output logic [NUM_SLOTS-1:0][AMP_W-1:0] tone_amp,
    output logic [NUM_SLOTS-1:0][ATTEN_W-1:0] tone_atten,

    input logic [NUM_SLOTS-1:0] pulse_state_busy,
    input logic pulse_state_quiet,

    output logic [NUM_SLOTS-1:0] demod_slots,
    output logic demod_flag_first,
    output logic demod_flag_en,
    output logic demod_acc_first,
    output logic demod_acc_en,
    output logic demod_dump,
    output logic signed [EXP_W-1:0] demod_exp_adjust,
    input logic demod_busy,

    input  logic  dump_valid,
    output logic  dump_ready,
    input  dump_t dump_data,

    output logic verdict_req,
    output seg_state_t verdict_seg,
    input logic verdict_ack,
    input verdict_e verdict_verdict,

    input tone_entry_t [NUM_SLOTS-1:0] tone_table_active,
    input logic [NUM_SLOTS-1:0] tone_table_pending,

    output logic   points_valid,
    input  logic   points_ready,
    output point_t points_data,

    output logic seg_records_valid,
    input logic seg_records_ready,
    output rec_beat_t seg_records_data,

    output logic ref_plan_valid,
    input logic ref_plan_ready,
    output ref_plan_t ref_plan_data,

    input logic window_valid,
    output logic window_ready,
    input window_t window_data,
    output logic window_windows_on
);

  // INTERFACES
  lr_job_if job_if ();
  lr_tone_src_if #(.NUM_SLOTS(NUM_SLOTS)) tone_if ();
  lr_pulse_state_if #(.NUM_SLOTS(NUM_SLOTS)) pulse_state_if ();
  lr_demod_ctrl_if #(.NUM_SLOTS(NUM_SLOTS)) demod_if ();
  lr_stream_if #(.T(dump_t)) dump_if ();
  lr_verdict_if verdict_if ();
  lr_tone_table_if #(.NUM_SLOTS(NUM_SLOTS)) tone_table_if ();
  lr_stream_if #(.T(point_t)) points_if ();
  lr_stream_if #(.T(rec_beat_t)) seg_records_if ();
  lr_stream_if #(.T(ref_plan_t)) ref_plan_if ();
  lr_window_if window_if ();

  assign job_if.start = job_start;
  assign job_if.active = job_active;
  assign job_if.desc = job_desc;
  assign job_if.cfg = job_cfg;
  assign job_if.halt = job_halt;

  assign tone_on = tone_if.on;
  assign tone_freq = tone_if.freq;
  assign tone_amp = tone_if.amp;
  assign tone_atten = tone_if.atten;

  assign pulse_state_if.busy = pulse_state_busy;
  assign pulse_state_if.quiet = pulse_state_quiet;

  assign demod_slots = demod_if.slots;
  assign demod_flag_first = demod_if.flag_first;
  assign demod_flag_en = demod_if.flag_en;
  assign demod_acc_first = demod_if.acc_first;
  assign demod_acc_en = demod_if.acc_en;
  assign demod_dump = demod_if.dump;
  assign demod_exp_adjust = demod_if.exp_adjust;
  assign demod_if.busy = demod_busy;

  assign dump_if.valid = dump_valid;
  assign dump_ready = dump_if.ready;
  assign dump_if.data = dump_data;

  assign verdict_req = verdict_if.req;
  assign verdict_seg = verdict_if.seg;
  assign verdict_if.ack = verdict_ack;
  assign verdict_if.verdict = verdict_verdict;

  assign tone_table_if.active = tone_table_active;
  assign tone_table_if.pending = tone_table_pending;

  assign points_valid = points_if.valid;
  assign points_if.ready = points_ready;
  assign points_data = points_if.data;

  assign seg_records_valid = seg_records_if.valid;
  assign seg_records_if.ready = seg_records_ready;
  assign seg_records_data = seg_records_if.data;

  assign ref_plan_valid = ref_plan_if.valid;
  assign ref_plan_if.ready = ref_plan_ready;
  assign ref_plan_data = ref_plan_if.data;

  assign window_if.valid = window_valid;
  assign window_ready = window_if.ready;
  assign window_if.data = window_data;
  assign window_windows_on = window_if.windows_on;

  // SWEEP SEQUENCER
  lr_sweep_seq #(
      .NUM_SLOTS(NUM_SLOTS),
      .LANES(LANES)
  ) u_sweep_seq (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_if),
      .tone(tone_if),
      .pulse_state(pulse_state_if),
      .demod(demod_if),
      .dump(dump_if),
      .lo_locked(lo_locked),
      .verdict(verdict_if),
      .tone_table(tone_table_if),
      .points(points_if),
      .seg_records(seg_records_if),
      .ref_plan(ref_plan_if),
      .window(window_if),
      .desc_error(desc_error)
  );

endmodule
