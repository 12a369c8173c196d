// Readout engine with flat ports, for layout.
module lr_readout_wrap
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,
    output logic [NUM_SLOTS-1:0] busy,
    input logic host_mem_wr,
    input logic [1:0] host_mem_sel,
    input logic [15:0] host_mem_addr,
    input logic [31:0] host_mem_wdata,
    output logic [FB_MASK_W-1:0] fb_mask,
    output logic fb_valid,
    output logic shot_drop,

    input logic  job_start,
    input logic  job_active,
    input desc_t job_desc,
    input cfg_t  job_cfg,
    input logic  job_halt,

    input logic cmd_play,
    input logic [NUM_SLOTS-1:0] cmd_play_slots,
    input logic [ENV_ADDR_W-1:0] cmd_play_row,
    input logic [ENV_LEN_W-1:0] cmd_play_length,
    input logic cmd_acquire,
    input logic [NUM_SLOTS-1:0] cmd_acq_slots,
    input logic [ENV_ADDR_W-1:0] cmd_acq_row,
    input logic [ACQ_DELAY_W-1:0] cmd_acq_delay,
    input logic [ENV_LEN_W-1:0] cmd_acq_length,
    input logic cmd_acq_record,
    output logic cmd_play_active,
    output logic cmd_acq_active,
    output logic cmd_overlap,
    output logic cmd_result_valid,
    output logic [FB_MASK_W-1:0] cmd_result_mask,
    output logic cmd_records_idle,

    input tone_entry_t [NUM_SLOTS-1:0] tone_table_active,
    input logic [NUM_SLOTS-1:0] tone_table_pending,

    output logic [NUM_SLOTS-1:0] tone_on,
    output logic [NUM_SLOTS-1:0][FREQ_W-1:0] tone_freq,
    output logic [NUM_SLOTS-1:0][AMP_W-1:0] tone_amp,
    output logic [NUM_SLOTS-1:0][ATTEN_W-1:0] tone_atten,

    output logic [NUM_SLOTS-1:0] acq_acc_en,
    output logic [NUM_SLOTS-1:0] acq_acc_first,
    output logic signed [NUM_SLOTS-1:0][WEIGHT_W-1:0] acq_weight,
    output logic [NUM_SLOTS-1:0] acq_dump,
    input logic [NUM_SLOTS-1:0] acq_result_valid,
    input logic signed [NUM_SLOTS-1:0][ACC_W-1:0] acq_result_i,
    input logic signed [NUM_SLOTS-1:0][ACC_W-1:0] acq_result_q,

    output logic records_valid,
    input logic records_ready,
    output rec_beat_t records_data
);

  // INTERFACES
  lr_job_if job_if ();
  lr_pulse_cmd_if #(.NUM_SLOTS(NUM_SLOTS)) cmd_if ();
  lr_tone_table_if #(.NUM_SLOTS(NUM_SLOTS)) tone_table_if ();
  lr_tone_src_if #(.NUM_SLOTS(NUM_SLOTS)) tone_if ();
  lr_acq_if #(.NUM_SLOTS(NUM_SLOTS)) acq_if ();
  lr_stream_if #(.T(rec_beat_t)) records_if ();

  assign job_if.start = job_start;
  assign job_if.active = job_active;
  assign job_if.desc = job_desc;
  assign job_if.cfg = job_cfg;
  assign job_if.halt = job_halt;

  assign cmd_if.play = cmd_play;
  assign cmd_if.play_slots = cmd_play_slots;
  assign cmd_if.play_row = cmd_play_row;
  assign cmd_if.play_length = cmd_play_length;
  assign cmd_if.acquire = cmd_acquire;
  assign cmd_if.acq_slots = cmd_acq_slots;
  assign cmd_if.acq_row = cmd_acq_row;
  assign cmd_if.acq_delay = cmd_acq_delay;
  assign cmd_if.acq_length = cmd_acq_length;
  assign cmd_if.acq_record = cmd_acq_record;
  assign cmd_play_active = cmd_if.play_active;
  assign cmd_acq_active = cmd_if.acq_active;
  assign cmd_overlap = cmd_if.overlap;
  assign cmd_result_valid = cmd_if.result_valid;
  assign cmd_result_mask = cmd_if.result_mask;
  assign cmd_records_idle = cmd_if.records_idle;

  assign tone_table_if.active = tone_table_active;
  assign tone_table_if.pending = tone_table_pending;

  assign tone_on = tone_if.on;
  assign tone_freq = tone_if.freq;
  assign tone_amp = tone_if.amp;
  assign tone_atten = tone_if.atten;

  assign acq_acc_en = acq_if.acc_en;
  assign acq_acc_first = acq_if.acc_first;
  assign acq_weight = acq_if.weight;
  assign acq_dump = acq_if.dump;
  assign acq_if.result_valid = acq_result_valid;
  assign acq_if.result_i = acq_result_i;
  assign acq_if.result_q = acq_result_q;

  assign records_valid = records_if.valid;
  assign records_if.ready = records_ready;
  assign records_data = records_if.data;

  // READOUT ENGINE
  lr_readout #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_readout (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_if),
      .cmd(cmd_if),
      .tone_table(tone_table_if),
      .tone(tone_if),
      .acq(acq_if),
      .busy(busy),
      .host_mem_wr(host_mem_wr),
      .host_mem_sel(host_mem_sel),
      .host_mem_addr(host_mem_addr),
      .host_mem_wdata(host_mem_wdata),
      .fb_mask(fb_mask),
      .fb_valid(fb_valid),
      .records(records_if),
      .shot_drop(shot_drop)
  );

endmodule
