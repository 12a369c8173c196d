// Error monitor with flat ports, for layout.
module lr_err_mon_wrap
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic lo_locked,
    input logic sweep_desc_error,
    input logic sweep_chain_done,
    input logic sweep_units_idle,
    input logic [NUM_RINGS-1:0] ring_idle,
    input logic [NUM_RINGS-1:0][23:0] ring_size,
    input logic pulse_desc_error,
    input logic pulse_chain_done,
    input logic pulse_program_error,
    input prog_error_t pulse_program_cause,
    input logic pulse_records_idle,
    input logic pulse_result,

    input logic sweep_job_start,
    input logic sweep_job_active,
    input desc_t sweep_job_desc,
    input cfg_t sweep_job_cfg,
    input logic sweep_job_abort,
    output logic sweep_job_halt,
    output logic sweep_job_done,
    output done_status_e sweep_job_status,

    input logic pulse_job_start,
    input logic pulse_job_active,
    input desc_t pulse_job_desc,
    input cfg_t pulse_job_cfg,
    input logic pulse_job_abort,
    output logic pulse_job_halt,
    output logic pulse_job_done,
    output done_status_e pulse_job_status,

    input logic verdict_req,
    input seg_state_t verdict_seg,
    output logic verdict_ack,
    output verdict_e verdict_verdict,

    input logic [1:0] err_events_axi_error,
    input axi_resp_e [1:0] err_events_axi_resp,
    input logic [1:0][AXI_ADDR_W-1:0] err_events_axi_addr,
    input logic err_events_bus_fault,
    input logic [1:0] err_events_fifo_overflow,
    input logic err_events_cand_overflow,

    input logic norm_points_valid,
    input logic norm_points_ready,
    input norm_point_t norm_points_data,

    input logic  cands_valid,
    input logic  cands_ready,
    input cand_t cands_data,

    output logic sweep_records_valid,
    input logic sweep_records_ready,
    output rec_beat_t sweep_records_data,

    output logic pulse_records_valid,
    input logic pulse_records_ready,
    output rec_beat_t pulse_records_data
);

  // INTERFACES
  lr_job_if sweep_job_if ();
  lr_job_if pulse_job_if ();
  lr_verdict_if verdict_if ();
  lr_err_event_if err_events_if ();
  lr_stream_if #(.T(norm_point_t)) norm_points_if ();
  lr_stream_if #(.T(cand_t)) cands_if ();
  lr_stream_if #(.T(rec_beat_t)) sweep_records_if ();
  lr_stream_if #(.T(rec_beat_t)) pulse_records_if ();

  assign sweep_job_if.start = sweep_job_start;
  assign sweep_job_if.active = sweep_job_active;
  assign sweep_job_if.desc = sweep_job_desc;
  assign sweep_job_if.cfg = sweep_job_cfg;
  assign sweep_job_if.abort = sweep_job_abort;
  assign sweep_job_halt = sweep_job_if.halt;
  assign sweep_job_done = sweep_job_if.done;
  assign sweep_job_status = sweep_job_if.status;

  assign pulse_job_if.start = pulse_job_start;
  assign pulse_job_if.active = pulse_job_active;
  assign pulse_job_if.desc = pulse_job_desc;
  assign pulse_job_if.cfg = pulse_job_cfg;
  assign pulse_job_if.abort = pulse_job_abort;
  assign pulse_job_halt = pulse_job_if.halt;
  assign pulse_job_done = pulse_job_if.done;
  assign pulse_job_status = pulse_job_if.status;

  assign verdict_if.req = verdict_req;
  assign verdict_if.seg = verdict_seg;
  assign verdict_ack = verdict_if.ack;
  assign verdict_verdict = verdict_if.verdict;

  assign err_events_if.axi_error = err_events_axi_error;
  assign err_events_if.axi_resp = err_events_axi_resp;
  assign err_events_if.axi_addr = err_events_axi_addr;
  assign err_events_if.bus_fault = err_events_bus_fault;
  assign err_events_if.fifo_overflow = err_events_fifo_overflow;
  assign err_events_if.cand_overflow = err_events_cand_overflow;

  assign norm_points_if.valid = norm_points_valid;
  assign norm_points_if.ready = norm_points_ready;
  assign norm_points_if.data = norm_points_data;

  assign cands_if.valid = cands_valid;
  assign cands_if.ready = cands_ready;
  assign cands_if.data = cands_data;

  assign sweep_records_valid = sweep_records_if.valid;
  assign sweep_records_if.ready = sweep_records_ready;
  assign sweep_records_data = sweep_records_if.data;

  assign pulse_records_valid = pulse_records_if.valid;
  assign pulse_records_if.ready = pulse_records_ready;
  assign pulse_records_data = pulse_records_if.data;

  // ERROR MONITOR
  lr_err_mon #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_err_mon (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_job(sweep_job_if),
      .pulse_job(pulse_job_if),
      .verdict(verdict_if),
      .lo_locked(lo_locked),
      .err_events(err_events_if),
      .norm_points(norm_points_if),
      .cands(cands_if),
      .sweep_desc_error(sweep_desc_error),
      .sweep_chain_done(sweep_chain_done),
      .sweep_units_idle(sweep_units_idle),
      .ring_idle(ring_idle),
      .ring_size(ring_size),
      .pulse_desc_error(pulse_desc_error),
      .pulse_chain_done(pulse_chain_done),
      .pulse_program_error(pulse_program_error),
      .pulse_program_cause(pulse_program_cause),
      .pulse_records_idle(pulse_records_idle),
      .pulse_result(pulse_result),
      .sweep_records(sweep_records_if),
      .pulse_records(pulse_records_if)
  );

endmodule
