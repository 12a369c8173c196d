// Feedback sequencer with flat ports, for layout.
module lr_fb_seq_wrap
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_SLOTS-1:0] busy,
    output logic quiet,
    input logic trigger_seen,
    output logic trigger_out,
    input logic host_mem_wr,
    input logic [1:0] host_mem_sel,
    input logic [15:0] host_mem_addr,
    input logic [31:0] host_mem_wdata,
    output logic desc_error,
    output logic finished,
    output logic program_error,
    output prog_error_t error_cause,

    input logic  job_start,
    input logic  job_active,
    input desc_t job_desc,
    input cfg_t  job_cfg,
    input logic  job_halt,

    output logic cmd_play,
    output logic [NUM_SLOTS-1:0] cmd_play_slots,
    output logic [ENV_ADDR_W-1:0] cmd_play_row,
    output logic [ENV_LEN_W-1:0] cmd_play_length,
    output logic cmd_acquire,
    output logic [NUM_SLOTS-1:0] cmd_acq_slots,
    output logic [ENV_ADDR_W-1:0] cmd_acq_row,
    output logic [ACQ_DELAY_W-1:0] cmd_acq_delay,
    output logic [ENV_LEN_W-1:0] cmd_acq_length,
    output logic cmd_acq_record,
    input logic cmd_play_active,
    input logic cmd_acq_active,
    input logic cmd_overlap,
    input logic cmd_result_valid,
    input logic [FB_MASK_W-1:0] cmd_result_mask,
    input logic cmd_records_idle
);

  // INTERFACES
  lr_job_if job_if ();
  lr_pulse_cmd_if #(.NUM_SLOTS(NUM_SLOTS)) cmd_if ();

  assign job_if.start = job_start;
  assign job_if.active = job_active;
  assign job_if.desc = job_desc;
  assign job_if.cfg = job_cfg;
  assign job_if.halt = job_halt;

  assign cmd_play = cmd_if.play;
  assign cmd_play_slots = cmd_if.play_slots;
  assign cmd_play_row = cmd_if.play_row;
  assign cmd_play_length = cmd_if.play_length;
  assign cmd_acquire = cmd_if.acquire;
  assign cmd_acq_slots = cmd_if.acq_slots;
  assign cmd_acq_row = cmd_if.acq_row;
  assign cmd_acq_delay = cmd_if.acq_delay;
  assign cmd_acq_length = cmd_if.acq_length;
  assign cmd_acq_record = cmd_if.acq_record;
  assign cmd_if.play_active = cmd_play_active;
  assign cmd_if.acq_active = cmd_acq_active;
  assign cmd_if.overlap = cmd_overlap;
  assign cmd_if.result_valid = cmd_result_valid;
  assign cmd_if.result_mask = cmd_result_mask;
  assign cmd_if.records_idle = cmd_records_idle;

  // FEEDBACK SEQUENCER
  lr_fb_seq #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_fb_seq (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_if),
      .cmd(cmd_if),
      .busy(busy),
      .quiet(quiet),
      .trigger_seen(trigger_seen),
      .trigger_out(trigger_out),
      .host_mem_wr(host_mem_wr),
      .host_mem_sel(host_mem_sel),
      .host_mem_addr(host_mem_addr),
      .host_mem_wdata(host_mem_wdata),
      .desc_error(desc_error),
      .finished(finished),
      .program_error(program_error),
      .error_cause(error_cause)
  );

endmodule
