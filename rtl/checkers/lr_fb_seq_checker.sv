// Command, quiet time and loop stack rules of the feedback sequencer.
module lr_fb_seq_checker
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 active,
    input logic                 start,
    input logic                 halt,
    input logic                 readout,
    input logic                 running,       // executing an instruction or a shot
    input logic                 fetch,
    input logic                 host_write,
    input logic                 play,
    input logic                 acquire,
    input logic                 quiet,
    input logic [NUM_SLOTS-1:0] busy,
    input logic [          2:0] depth,
    input logic                 push,
    input logic                 pop,
    input logic                 trigger_out,
    input logic [          7:0] trigger_left,
    input logic                 finished,
    input logic                 program_error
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

  // Checks that look one cycle back skip the first cycle after a reset. The
  // reset may be one cycle wide, and the state sampled in it is the state
  // from before the reset.
  logic armed;

  always @(posedge clk) begin
    armed <= reset_seen && rst_n;
  end

  // INSTRUCTIONS
  a_one_command :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !readout |-> !(play && acquire))
  else $error("a program issued a play and an acquisition in one cycle");

  // A running program reads the RAM in every cycle. A read in any other
  // cycle ends a wait or starts the job, and its instruction runs next. A
  // wait that ends at address 255 stops on a program error instead.
  a_fetch_then_run :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt || start) fetch &&
                   !readout && !running |=> running || program_error)
  else $error("fetched instruction not executed in the next cycle");

  a_run_after_fetch :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) armed && running && !readout
                   |-> $past(
      fetch
  ))
  else $error("instruction executed without a fetch in the cycle before");

  a_no_load_in_job :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) host_write |-> !fetch)
  else $error("host write to the program memory meets a fetch");

  // COMMANDS
  a_play_allowed :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) armed && play |-> $past(
      running
  ) && $past(
      active
  ) && !$past(
      halt
  ))
  else $error("play issued outside a running job");

  a_acquire_allowed :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) armed && acquire |-> $past(
      running
  ) && $past(
      active
  ) && !$past(
      halt
  ))
  else $error("acquisition issued outside a running job");

  a_halt_stops :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) halt |=> !running && !play &&
                   !acquire)
  else $error("sequencer still running after halt");

  // QUIET TIME
  a_quiet_not_busy :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) quiet |-> (busy == '0))
  else $error("pulse side quiet while a slot is busy");

  a_quiet_not_at_issue :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) (play || acquire) |-> !quiet)
  else $error("pulse side quiet in the cycle of an issue");

  a_quiet_start :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) start |-> !quiet)
  else $error("pulse side quiet in a job's first cycle");

  // LOOP STACK
  a_depth_bound :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) depth <= 3'd4)
  else $error("loop stack deeper than four");

  a_push_room :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt) push && !program_error
                   |-> depth < 3'd4)
  else $error("push on a full loop stack");

  a_pop_entry :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt) pop |-> depth != '0)
  else $error("pop of an empty loop stack");

  // TRIGGER AND END
  a_trigger_width :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) trigger_left != '0
                   |-> trigger_out)
  else $error("trigger count running with the output low");

  a_end_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) finished |-> active &&
                   !program_error)
  else $error("job finished outside a job or with an error");

endmodule

bind lr_fb_seq lr_fb_seq_checker #(
    .NUM_SLOTS(NUM_SLOTS)
) u_fb_seq_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .active       (job.active),
    .start        (job.start),
    .halt         (job.halt),
    .readout      (readout),
    .running      (state == STATE_RUN),
    .fetch        (fetch),
    .host_write   (u_program.write_instr),
    .play         (cmd.play),
    .acquire      (cmd.acquire),
    .quiet        (quiet),
    .busy         (busy),
    .depth        (depth),
    .push         (push),
    .pop          (pop),
    .trigger_out  (trigger_out),
    .trigger_left (trigger_left),
    .finished     (finished),
    .program_error(program_error)
);
