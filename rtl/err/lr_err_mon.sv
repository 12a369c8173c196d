// Error monitor: segment verdicts, job ends and end records of both sides.
module lr_err_mon
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,

          lr_job_if.finisher      sweep_job,
          lr_job_if.finisher      pulse_job,
          lr_verdict_if.judge     verdict,
    input logic                   lo_locked,
          lr_err_event_if.monitor err_events,
          lr_stream_if.monitor    norm_points,
          lr_stream_if.monitor    cands,

    input logic                 sweep_desc_error,
    input logic                 sweep_chain_done,
    input logic                 sweep_units_idle,  // no tone table commit left to land
    input logic [NUM_RINGS-1:0] ring_idle,
    input logic [NUM_RINGS-1:0][23:0] ring_size,

    input logic        pulse_desc_error,
    input logic        pulse_chain_done,
    input logic        pulse_program_error,
    input prog_error_t pulse_program_cause,
    input logic        pulse_records_idle,   // no shot record on its way to the ring
    input logic        pulse_result,         // one ended acquisition

    lr_stream_if.source sweep_records,
    lr_stream_if.source pulse_records
);

  localparam logic [1:0] MAX_CLIP_RETRIES = 2'd3;
  localparam logic [1:0] MAX_GAP_RETRIES = 2'd1;

  // SEGMENT VERDICTS
  logic       sweep_halted;
  logic       verdict_ack;
  verdict_e   verdict_value;
  verdict_e   verdict_next;
  seg_state_t segment;
  logic       segment_retry;
  logic       segment_flagged;

  assign segment = verdict.seg;

  always_comb begin
    if (sweep_halted || !sweep_job.active) begin
      verdict_next = VERDICT_ABORT;
    end else if (segment.flags.unlock || !lo_locked) begin
      verdict_next = VERDICT_WAIT_LOCK;
    end else if (segment.flags.clipped) begin
      verdict_next = (segment.retries < MAX_CLIP_RETRIES) ? VERDICT_RETRY_LOWER :
          VERDICT_RELEASE_CLIPPED;
    end else if (segment.flags.gap) begin
      verdict_next = (segment.gap_retries < MAX_GAP_RETRIES) ? VERDICT_REMEASURE :
          VERDICT_RELEASE_GAP;
    end else begin
      verdict_next = VERDICT_RELEASE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_ack   <= 1'b0;
      verdict_value <= VERDICT_RELEASE;
    end else begin
      verdict_ack <= verdict.req && !verdict_ack;
      if (verdict.req && !verdict_ack) begin
        verdict_value <= verdict_next;
      end
    end
  end

  assign verdict.ack = verdict_ack;
  assign verdict.verdict = verdict_value;

  assign segment_retry = verdict_ack && ((verdict_value == VERDICT_RETRY_LOWER) ||
      (verdict_value == VERDICT_WAIT_LOCK) || (verdict_value == VERDICT_REMEASURE));
  assign segment_flagged = verdict_ack && ((verdict_value == VERDICT_RELEASE_CLIPPED) ||
      (verdict_value == VERDICT_RELEASE_GAP));

  // RING SIZES
  // The register file refuses a size below the minimum, so only the reset
  // size of 0 fails this check.
  logic [NUM_RINGS-1:0] ring_ready;

  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      ring_ready[ring] = (ring_size[ring] >= ring_min_size(ring, NUM_SLOTS));
    end
  end

  // SWEEP SIDE
  norm_point_t point;
  logic        point_accepted;
  logic        cand_accepted;

  assign point          = norm_points.data;
  assign point_accepted = norm_points.valid && norm_points.ready;
  assign cand_accepted  = cands.valid && cands.ready;

  lr_err_side u_sweep (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (sweep_job.start),
      .active          (sweep_job.active),
      .tag             (sweep_job.desc.tag),
      .watchdog        (sweep_job.desc.watchdog),
      .abort           (sweep_job.abort),
      .halt            (sweep_job.halt),
      .done            (sweep_job.done),
      .status          (sweep_job.status),
      .halted          (sweep_halted),
      .chain_done      (sweep_chain_done),
      .desc_error      (sweep_desc_error),
      .rings_ready     (ring_ready[RING_TRACE] && ring_ready[RING_REPORT]),
      .record_ring_ready(ring_ready[RING_REPORT]),
      .program_error   (1'b0),
      .program_cause   ('0),
      .rings_idle      (ring_idle[RING_TRACE] && ring_idle[RING_REPORT]),
      .record_ring_idle(ring_idle[RING_REPORT]),
      .units_idle      (sweep_units_idle),
      .axi_error       (err_events.axi_error[SIDE_SWEEP]),
      .axi_resp        (err_events.axi_resp[SIDE_SWEEP]),
      .axi_addr        (err_events.axi_addr[SIDE_SWEEP]),
      .bus_fault       (err_events.bus_fault),
      .fifo_overflow   (err_events.fifo_overflow[SIDE_SWEEP]),
      .cand_overflow   (err_events.cand_overflow),
      .point_accepted  (point_accepted),
      .point_flags     (point.word.flags),
      .cand_accepted   (cand_accepted),
      .segment_retry   (segment_retry),
      .segment_flagged (segment_flagged),
      .rec_valid       (sweep_records.valid),
      .rec_ready       (sweep_records.ready),
      .rec_data        (sweep_records.data)
  );

  // PULSE SIDE
  // Ended acquisitions are counted in the points field of the done record.
  logic pulse_halted;

  lr_err_side u_pulse (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (pulse_job.start),
      .active          (pulse_job.active),
      .tag             (pulse_job.desc.tag),
      .watchdog        (pulse_job.desc.watchdog),
      .abort           (pulse_job.abort),
      .halt            (pulse_job.halt),
      .done            (pulse_job.done),
      .status          (pulse_job.status),
      .halted          (pulse_halted),
      .chain_done      (pulse_chain_done),
      .desc_error      (pulse_desc_error),
      .rings_ready     (ring_ready[RING_READOUT]),
      .record_ring_ready(ring_ready[RING_READOUT]),
      .program_error   (pulse_program_error),
      .program_cause   (pulse_program_cause),
      .rings_idle      (ring_idle[RING_READOUT] && pulse_records_idle),
      .record_ring_idle(ring_idle[RING_READOUT]),
      .units_idle      (1'b1),
      .axi_error       (err_events.axi_error[SIDE_PULSE]),
      .axi_resp        (err_events.axi_resp[SIDE_PULSE]),
      .axi_addr        (err_events.axi_addr[SIDE_PULSE]),
      .bus_fault       (err_events.bus_fault),
      .fifo_overflow   (err_events.fifo_overflow[SIDE_PULSE]),
      .cand_overflow   (1'b0),
      .point_accepted  (pulse_result),
      .point_flags     ('0),
      .cand_accepted   (1'b0),
      .segment_retry   (1'b0),
      .segment_flagged (1'b0),
      .rec_valid       (pulse_records.valid),
      .rec_ready       (pulse_records.ready),
      .rec_data        (pulse_records.data)
  );

  // UNUSED
  logic unused_inputs;
  assign unused_inputs = ^{pulse_halted, point, cands.data, segment.index, segment.atten, pulse_job.cfg, sweep_job.cfg,
                           sweep_job.desc, pulse_job.desc};

endmodule
