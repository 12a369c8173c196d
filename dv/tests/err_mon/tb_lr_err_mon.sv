// Flat-port wrapper around the error monitor for its unit test.
module tb_lr_err_mon
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  sweep_start,
    input  logic                  sweep_active,
    input  logic                  sweep_abort,
    input  logic [     TAG_W-1:0] sweep_tag,
    input  logic [          31:0] sweep_watchdog,
    output logic                  sweep_halt,
    output logic                  sweep_done,
    output logic [           3:0] sweep_status,
    input  logic                  pulse_start,
    input  logic                  pulse_active,
    input  logic [     TAG_W-1:0] pulse_tag,
    output logic                  pulse_done,
    output logic [           3:0] pulse_status,
    input  logic                  point_valid,
    input  logic                  point_ready,
    input  logic                  cand_valid,
    input  logic                  cand_ready,
    input  logic                  sweep_chain_done,
    input  logic                  sweep_units_idle,
    input  logic                  sweep_rings_idle,
    input  logic                  pulse_chain_done,
    input  logic                  pulse_result,
    output logic                  sweep_rec_valid,
    input  logic                  sweep_rec_ready,
    output logic [AXI_DATA_W-1:0] sweep_rec_data,
    output logic                  sweep_rec_last,
    output logic                  pulse_rec_valid,
    input  logic                  pulse_rec_ready,
    output logic [AXI_DATA_W-1:0] pulse_rec_data,
    output logic                  pulse_rec_last
);

  localparam logic [23:0] RING_BYTES = 24'h01_0000;

  lr_job_if sweep_job ();
  lr_job_if pulse_job ();
  lr_verdict_if verdict ();
  lr_err_event_if err_events ();
  lr_stream_if #(.T(norm_point_t)) norm_points ();
  lr_stream_if #(.T(cand_t)) cands ();
  lr_stream_if #(.T(rec_beat_t)) sweep_records ();
  lr_stream_if #(.T(rec_beat_t)) pulse_records ();

  // JOBS
  always_comb begin
    sweep_job.start         = sweep_start;
    sweep_job.active        = sweep_active;
    sweep_job.desc          = '0;
    sweep_job.desc.tag      = sweep_tag;
    sweep_job.desc.watchdog = sweep_watchdog;
    sweep_job.cfg           = '0;
    sweep_job.abort         = sweep_abort;
    pulse_job.start         = pulse_start;
    pulse_job.active        = pulse_active;
    pulse_job.desc          = '0;
    pulse_job.desc.tag      = pulse_tag;
    pulse_job.desc.kind     = JOB_READOUT;
    pulse_job.cfg           = '0;
    pulse_job.abort         = 1'b0;
  end

  assign sweep_halt   = sweep_job.halt;
  assign sweep_done   = sweep_job.done;
  assign sweep_status = sweep_job.status;
  assign pulse_done   = pulse_job.done;
  assign pulse_status = pulse_job.status;

  // QUIET INPUTS
  always_comb begin
    verdict.req              = 1'b0;
    verdict.seg              = '0;
    err_events.axi_error     = '0;
    err_events.axi_resp      = '{default: AXI_OKAY};
    err_events.axi_addr      = '0;
    err_events.bus_fault     = 1'b0;
    err_events.fifo_overflow = '0;
    err_events.cand_overflow = 1'b0;
  end

  // RINGS
  logic [NUM_RINGS-1:0] ring_idle;

  always_comb begin
    ring_idle              = '1;
    ring_idle[RING_TRACE]  = sweep_rings_idle;
    ring_idle[RING_REPORT] = sweep_rings_idle;
  end

  // COUNTED STREAMS
  always_comb begin
    norm_points.valid = point_valid;
    norm_points.ready = point_ready;
    norm_points.data  = '0;
    cands.valid       = cand_valid;
    cands.ready       = cand_ready;
    cands.data        = '0;
  end

  // RECORDS
  assign sweep_rec_valid     = sweep_records.valid;
  assign sweep_records.ready = sweep_rec_ready;
  assign sweep_rec_data      = sweep_records.data.data;
  assign sweep_rec_last      = sweep_records.data.last;
  assign pulse_rec_valid     = pulse_records.valid;
  assign pulse_records.ready = pulse_rec_ready;
  assign pulse_rec_data      = pulse_records.data.data;
  assign pulse_rec_last      = pulse_records.data.last;

  lr_err_mon #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_err_mon (
      .clk                (clk),
      .rst_n              (rst_n),
      .sweep_job          (sweep_job.finisher),
      .pulse_job          (pulse_job.finisher),
      .verdict            (verdict.judge),
      .lo_locked          (1'b1),
      .err_events         (err_events.monitor),
      .norm_points        (norm_points.monitor),
      .cands              (cands.monitor),
      .sweep_desc_error   (1'b0),
      .sweep_chain_done   (sweep_chain_done),
      .sweep_units_idle   (sweep_units_idle),
      .ring_idle          (ring_idle),
      .ring_size          ({NUM_RINGS{RING_BYTES}}),
      .pulse_desc_error   (1'b0),
      .pulse_chain_done   (pulse_chain_done),
      .pulse_program_error(1'b0),
      .pulse_program_cause('0),
      .pulse_records_idle (1'b1),
      .pulse_result       (pulse_result),
      .sweep_records      (sweep_records.source),
      .pulse_records      (pulse_records.source)
  );

endmodule
