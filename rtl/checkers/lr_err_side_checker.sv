// Job end rules of one error monitor side.
module lr_err_side_checker
  import lr_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             start,
    input logic             active,
    input logic             abort,
    input logic             halt,
    input logic             done,
    input logic             bus_fault,
    input logic             overdue,
    input logic             units_idle,
    input logic      [31:0] watchdog,
    input logic             rec_valid,
    input logic             rec_ready,
    input rec_beat_t        rec_data,
    input logic             cand_accepted,
    input logic      [15:0] cand_count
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

  logic        job_open;
  logic        halt_seen;
  logic [33:0] age;

  // JOB TRACKING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open  <= 1'b0;
      halt_seen <= 1'b0;
      age       <= '0;
    end else begin
      if (age != '1) begin
        age <= age + 1'b1;
      end
      if (start) begin
        job_open  <= 1'b1;
        halt_seen <= 1'b0;
        age       <= 34'd1;
      end else if (done) begin
        job_open <= 1'b0;
      end
      if (halt) begin
        halt_seen <= 1'b1;
      end
    end
  end

  // END
  done_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) done |-> job_open && active)
  else $error("job done twice or while idle");

  halt_while_active :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) halt |-> active)
  else $error("halt while no job is active");

  // A second halt in one job comes only from a bus fault, the watchdog, a
  // host abort or an end without records
  halt_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
                   halt |-> !halt_seen || bus_fault || overdue || done || $past(abort))
  else $error("halt pulsed twice in one job");

  // A host abort is taken in every state of the job
  abort_taken :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rst_n && abort && job_open && !done |=> halt)
  else $error("host abort ignored while the job was running or ending");

  // The watchdog ends a job at most W cycles after it expired
  job_bounded :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) job_open && (watchdog != '0) |->
      age <= {watchdog, 1'b0} + 34'd1)
  else $error("job outlived twice its watchdog");

  // The specification bounds a job's DIP records well below the 16-bit
  // field of the done record, so the count never saturates
  cand_count_in_field :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) cand_accepted |-> cand_count != '1)
  else $error("candidate count of the done record saturated");

  // UNITS
  // The end records and done wait for the side's units, so no unit of a
  // job can still act once its end has begun
  records_after_units :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rec_valid |-> units_idle)
  else $error("end record while a unit of the side is busy");

  done_after_units :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) done |-> units_idle)
  else $error("job done while a unit of the side is busy");

  // RECORD STREAM
  record_valid_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt) rst_n && rec_valid && !rec_ready |=>
      rec_valid)
  else $error("end record valid dropped before ready");

  record_data_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt) rst_n && rec_valid && !rec_ready |=> $stable(
      rec_data
  ))
  else $error("end record beat changed while waiting");

  records_before_done :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rec_valid |-> active && !done)
  else $error("end record outside its job");

endmodule

bind lr_err_side lr_err_side_checker u_lr_err_side_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .active       (active),
    .abort        (abort),
    .halt         (halt),
    .done         (done),
    .bus_fault    (bus_fault_level),
    .overdue      (overdue),
    .units_idle   (units_idle),
    .watchdog     (watchdog),
    .rec_valid    (rec_valid),
    .rec_ready    (rec_ready),
    .rec_data     (rec_data),
    .cand_accepted(cand_accepted),
    .cand_count   (count_cands)
);
