// Busy, window, result and record rules of the readout engine.
module lr_readout_checker
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 halt,
    input logic                                 play,
    input logic                                 acquire,
    input logic      [NUM_SLOTS-1:0]            cmd_play_slots,
    input logic      [NUM_SLOTS-1:0]            cmd_acq_slots,
    input logic                                 play_start,
    input logic                                 acq_start,
    input logic                                 play_active,
    input logic                                 acq_active,
    input logic      [NUM_SLOTS-1:0]            play_slots,
    input logic      [NUM_SLOTS-1:0]            acq_slots,
    input logic      [NUM_SLOTS-1:0]            busy,
    input logic      [NUM_SLOTS-1:0]            tone_on,
    input logic      [NUM_SLOTS-1:0][AMP_W-1:0] tone_amp,
    input logic      [NUM_SLOTS-1:0]            acc_en,
    input logic      [NUM_SLOTS-1:0]            acc_first,
    input logic      [NUM_SLOTS-1:0]            dump,
    input logic      [NUM_SLOTS-1:0][     15:0] angle,
    input logic      [NUM_SLOTS-1:0][     31:0] threshold,
    input logic                                 overlap,
    input logic                                 result_valid,
    input logic                                 record_wanted,
    input logic                                 records_idle,
    input logic                                 fb_valid,
    input logic                                 env_read,
    input logic                                 weight_read,
    input logic                                 host_load,
    input logic                                 record_valid,
    input logic                                 record_ready,
    input rec_beat_t                            record_data,
    input logic                                 shot_drop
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

  // RESULT BOOKKEEPING
  // Accepted acquisitions minus results, cleared by a halt that drops the
  // acquisition in progress.
  logic [1:0] outstanding;

  always @(posedge clk) begin
    if (!rst_n || halt) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + 2'(acq_start) - 2'(result_valid);
    end
  end

  one_acquisition_outstanding :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) outstanding <= 2'd1)
  else $error("more than one acquisition outstanding");

  one_result_per_acquisition :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt) result_valid |->
      (outstanding == 2'd1) && acq_active)
  else $error("result without an outstanding acquisition");

  acquisition_ends_with_result :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      rst_n && acq_active && !result_valid && !halt |=> acq_active)
  else $error("acquisition ended without a result");

  result_ends_acquisition :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) result_valid |=> !acq_active)
  else $error("acquisition still active after its result");

  feedback_follows_result :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) fb_valid == $past(
      rst_n && result_valid
  ))
  else $error("fb_valid is not the registered result");

  // BUSY
  logic [NUM_SLOTS-1:0] issued;

  assign issued = (play_start ? cmd_play_slots : '0) | (acq_start ? cmd_acq_slots : '0);

  busy_covers_play :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) (play_slots & ~busy) == '0)
  else $error("slot of an active play is not busy");

  busy_covers_acquisition :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) (acq_slots & ~busy) == '0)
  else $error("slot of an active acquisition is not busy");

  busy_from_issue :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) (issued & ~busy) == '0)
  else $error("slot of a command issued in this cycle is not busy");

  busy_has_cause :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      (busy & ~(play_slots | acq_slots | issued)) == '0)
  else $error("slot busy without a play or an acquisition");

  play_slots_while_active :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !play_active |-> (play_slots == '0))
  else $error("play slots held outside a play");

  acquisition_slots_while_active :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !acq_active |-> (acq_slots == '0))
  else $error("acquisition slots held outside an acquisition");

  // OWNERSHIP AND AMPLITUDE
  ownership_follows_busy :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ##1 tone_on == $past(
      rst_n ? busy : '0
  ))
  else $error("pulse ownership is not the registered busy mask");

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    amplitude_only_when_owned :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) (tone_amp[slot] != '0) |-> tone_on[slot])
    else $error("slot %0d: pulse amplitude on a slot the pulse side does not own", slot);
  end

  // WINDOW
  acc_only_in_window :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) (acc_en != '0) |->
      acq_active && ((acc_en & ~acq_slots) == '0))
  else $error("acc_en outside an acquisition window or its slots");

  first_only_with_acc :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) (acc_first & ~acc_en) == '0)
  else $error("acc_first without acc_en");

  dump_in_acquisition :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) (dump != '0) |-> acq_active && (dump == '1))
  else $error("dump outside an acquisition or on part of the slots");

  angle_stable_in_acquisition :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) acq_active && $past(
      acq_active
  ) |-> $stable(
      angle
  ) && $stable(
      threshold
  ))
  else $error("captured angle or threshold changed during an acquisition");

  // COMMANDS
  play_refused :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rst_n && play && play_active |=> overlap)
  else $error("play issued during a play was not reported as an overlap");

  acquisition_refused :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rst_n && acquire && acq_active |=> overlap)
  else $error("acquisition issued during an acquisition was not reported as an overlap");

  overlap_has_cause :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) overlap |-> $past(
      (play && play_active) || (acquire && acq_active)
  ))
  else $error("overlap without a refused command");

  // MEMORIES
  no_load_during_pulses :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) host_load |-> !play_active && !acq_active)
  else $error("host memory load while a play or an acquisition is active");

  reads_only_when_active :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) (env_read |-> play_active || play_start)
      and (weight_read |-> acq_active))
  else $error("memory read outside a play or an acquisition");

  // RECORDS
  record_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      rst_n && record_valid && !record_ready && !halt |=> record_valid && $stable(
      record_data
  ))
  else $error("shot record beat withdrawn or changed before it was taken");

  records_idle_waits :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) (record_wanted || record_valid) |->
      !records_idle)
  else $error("records_idle with a shot record still to come");

  drop_on_full_queue :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) shot_drop |->
      result_valid && record_wanted && record_valid)
  else $error("shot record reported dropped without a full queue");

  shot_record_type :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) record_valid && $past(
      !record_valid || (record_ready && record_data.last)
  ) |-> (record_data.data[7:0] == REC_SHOT))
  else $error("record from the readout engine does not start with a shot header");

endmodule

bind lr_readout lr_readout_checker #(
    .NUM_SLOTS(NUM_SLOTS)
) u_lr_readout_checker (
    .clk(clk),
    .rst_n(rst_n),
    .halt(halt),
    .play(cmd.play),
    .acquire(cmd.acquire),
    .cmd_play_slots(cmd.play_slots),
    .cmd_acq_slots(cmd.acq_slots),
    .play_start(play_start),
    .acq_start(acq_start),
    .play_active(play_active),
    .acq_active(acq_active),
    .play_slots(play_slots),
    .acq_slots(acq_slots),
    .busy(busy),
    .tone_on(tone.on),
    .tone_amp(tone.amp),
    .acc_en(acq.acc_en),
    .acc_first(acq.acc_first),
    .dump(acq.dump),
    .angle(angle),
    .threshold(threshold),
    .overlap(cmd.overlap),
    .result_valid(result_valid),
    .record_wanted(record_wanted),
    .records_idle(cmd.records_idle),
    .fb_valid(fb_valid),
    .env_read(env_read),
    .weight_read(weight_read),
    .host_load(host_mem_wr && (host_mem_sel == SELECT_ENVELOPE || host_mem_sel == SELECT_WEIGHT)),
    .record_valid(records.valid),
    .record_ready(records.ready),
    .record_data(records.data),
    .shot_drop(shot_drop)
);
