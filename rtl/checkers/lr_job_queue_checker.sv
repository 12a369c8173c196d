// Queue depth, dispatch order and one job per side.
module lr_job_queue_checker
  import lr_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic  [QUEUE_COUNT_W-1:0] count,
    input logic                      dispatch,
    input logic                      head_pulse_side,
    input desc_t                     head,
    input cfg_t                      cfg,
    input logic                      sweep_start,
    input logic                      sweep_active,
    input logic                      sweep_done,
    input desc_t                     sweep_desc,
    input cfg_t                      sweep_cfg,
    input logic                      pulse_start,
    input logic                      pulse_active,
    input logic                      pulse_done,
    input desc_t                     pulse_desc,
    input cfg_t                      pulse_cfg
);

  // Checks start after the first reset, because a clock edge may come before
  // it in simulation and the state is random until then.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Properties that compare two cycles also sample rst_n, so that no attempt
  // compares a cycle before a reset with one after it. The disable covers only
  // the cycles with rst_n low, and a reset may be a single cycle.

  // DEPTH
  queue_bounded :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) count <= QUEUE_COUNT_W'(QUEUE_DEPTH))
  else $error("job queue above its depth");

  // ORDER
  sweep_start_is_head :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rst_n && dispatch && !head_pulse_side |=>
      sweep_start && (sweep_desc == $past(
      head
  )))
  else $error("sweep job is not the dispatched head");

  pulse_start_is_head :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rst_n && dispatch && head_pulse_side |=>
      pulse_start && (pulse_desc == $past(
      head
  )))
  else $error("pulse job is not the dispatched head");

  sweep_start_from_dispatch :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sweep_start |-> $past(
      dispatch && !head_pulse_side
  ))
  else $error("sweep job started without a dispatch");

  pulse_start_from_dispatch :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) pulse_start |-> $past(
      dispatch && head_pulse_side
  ))
  else $error("pulse job started without a dispatch");

  // ONE JOB PER SIDE
  sweep_kind :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sweep_start |->
      (sweep_desc.kind == JOB_SEARCH) || (sweep_desc.kind == JOB_TRACK))
  else $error("pulse-side job started on the sweep side");

  pulse_kind :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) pulse_start |->
      (pulse_desc.kind == JOB_READOUT) || (pulse_desc.kind == JOB_SEQUENCE))
  else $error("sweep-side job started on the pulse side");

  sweep_single_owner :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sweep_start |-> !$past(
      sweep_active
  ))
  else $error("sweep job started while another was active");

  pulse_single_owner :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) pulse_start |-> !$past(
      pulse_active
  ))
  else $error("pulse job started while another was active");

  sweep_active_from_start :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sweep_start |-> sweep_active)
  else $error("sweep start without active");

  pulse_active_from_start :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) pulse_start |-> pulse_active)
  else $error("pulse start without active");

  sweep_done_while_active :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sweep_done |-> sweep_active)
  else $error("sweep done while idle");

  pulse_done_while_active :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) pulse_done |-> pulse_active)
  else $error("pulse done while idle");

  sweep_desc_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sweep_active && !sweep_start |-> $stable(
      sweep_desc
  ))
  else $error("sweep descriptor changed during the job");

  pulse_desc_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) pulse_active && !pulse_start |-> $stable(
      pulse_desc
  ))
  else $error("pulse descriptor changed during the job");

  // CONFIGURATION SHADOW
  // Taken in the dispatch cycle, so a write in that cycle or later only
  // reaches later jobs
  sweep_cfg_from_dispatch :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rst_n && dispatch && !head_pulse_side |=>
      sweep_cfg == $past(
      cfg
  ))
  else $error("sweep configuration shadow is not the dispatch cycle's");

  pulse_cfg_from_dispatch :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rst_n && dispatch && head_pulse_side |=>
      pulse_cfg == $past(
      cfg
  ))
  else $error("pulse configuration shadow is not the dispatch cycle's");

  sweep_cfg_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sweep_active && !sweep_start |-> $stable(
      sweep_cfg
  ))
  else $error("sweep configuration shadow changed during the job");

  pulse_cfg_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) pulse_active && !pulse_start |-> $stable(
      pulse_cfg
  ))
  else $error("pulse configuration shadow changed during the job");

endmodule

bind lr_job_queue lr_job_queue_checker u_lr_job_queue_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .count          (count),
    .dispatch       (dispatch),
    .head_pulse_side(head_pulse_side),
    .head           (head),
    .cfg            (cfg),
    .sweep_start    (sweep_job.start),
    .sweep_active   (sweep_job.active),
    .sweep_done     (sweep_job.done),
    .sweep_desc     (sweep_job.desc),
    .sweep_cfg      (sweep_job.cfg),
    .pulse_start    (pulse_job.start),
    .pulse_active   (pulse_job.active),
    .pulse_done     (pulse_job.done),
    .pulse_desc     (pulse_job.desc),
    .pulse_cfg      (pulse_job.cfg)
);
