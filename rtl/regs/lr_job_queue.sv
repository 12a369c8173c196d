// Descriptor queue and in-order dispatcher for the sweep and pulse sides.
module lr_job_queue
  import lr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host side
    input  logic                          push,
    input  desc_raw_t                     push_desc,
    input  logic                          flush,
    input  logic                          sweep_abort,
    input  logic                          pulse_abort,
    input  cfg_t                          cfg,
    output logic      [QUEUE_COUNT_W-1:0] count,
    output logic                          full,
    output logic      [              1:0] head_waiting, // head can start on this side

    lr_job_if.dispatcher sweep_job,
    lr_job_if.dispatcher pulse_job
);

  desc_raw_t head_raw;
  desc_t     head;
  logic      head_valid;
  logic      head_pulse_side;
  logic      side_idle;
  logic      dispatch;
  logic      push_ready;

  // QUEUE
  lr_fifo #(
      .WIDTH($bits(desc_raw_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (push),
      .in_ready (push_ready),
      .in_data  (push_desc),
      .out_valid(head_valid),
      .out_ready(dispatch),
      .out_data (head_raw),
      .count    (count)
  );

  assign full                     = !push_ready;

  // DISPATCH
  // A flush in the same cycle removes the head, so it never starts.
  assign head                     = desc_unpack(head_raw);
  assign head_pulse_side          = (head.kind == JOB_READOUT) || (head.kind == JOB_SEQUENCE);
  assign side_idle                = head_pulse_side ? !pulse_job.active : !sweep_job.active;
  assign dispatch                 = head_valid && side_idle && !flush;

  // Without the flush term, so the register decode can use it loop free
  assign head_waiting[SIDE_SWEEP] = head_valid && !sweep_job.active && !head_pulse_side;
  assign head_waiting[SIDE_PULSE] = head_valid && !pulse_job.active && head_pulse_side;

  // SWEEP SIDE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_job.start  <= 1'b0;
      sweep_job.active <= 1'b0;
      sweep_job.abort  <= 1'b0;
      sweep_job.desc   <= '0;
      sweep_job.cfg    <= '0;
    end else begin
      sweep_job.start <= dispatch && !head_pulse_side;
      sweep_job.abort <= sweep_abort && sweep_job.active && !sweep_job.done;
      if (dispatch && !head_pulse_side) begin
        sweep_job.active <= 1'b1;
        sweep_job.desc   <= head;
        sweep_job.cfg    <= cfg;
      end else if (sweep_job.done) begin
        sweep_job.active <= 1'b0;
      end
    end
  end

  // PULSE SIDE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pulse_job.start  <= 1'b0;
      pulse_job.active <= 1'b0;
      pulse_job.abort  <= 1'b0;
      pulse_job.desc   <= '0;
      pulse_job.cfg    <= '0;
    end else begin
      pulse_job.start <= dispatch && head_pulse_side;
      pulse_job.abort <= pulse_abort && pulse_job.active && !pulse_job.done;
      if (dispatch && head_pulse_side) begin
        pulse_job.active <= 1'b1;
        pulse_job.desc   <= head;
        pulse_job.cfg    <= cfg;
      end else if (pulse_job.done) begin
        pulse_job.active <= 1'b0;
      end
    end
  end

endmodule
