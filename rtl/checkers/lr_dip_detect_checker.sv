// Slot read-after-write order, decision queue bound, noise level and end of sweep of the dip detector.
module lr_dip_detect_checker
  import lr_pkg::*;
#(
    parameter int unsigned SLOT_BITS = 4,
    parameter int unsigned DECISION_DEPTH = 4,
    parameter int unsigned DECISION_COUNT_W = 3,
    parameter int unsigned NOISE_COUNT_W = 7,
    parameter int unsigned NOISE_READY = 24,
    parameter int unsigned ADVANCE_COPIES = 1
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       halt,
    input logic                                       advance,
    input logic [  ADVANCE_COPIES-1:0]                advance_copies,
    input logic                                       a_valid,
    input logic [       SLOT_BITS-1:0]                a_slot,
    input logic [                 4:0]                later_valid,  // stages B to E
    input logic [                 4:0][SLOT_BITS-1:0] later_slot,
    input logic [DECISION_COUNT_W-1:0]                queue_count,
    input logic                                       push_first,
    input logic                                       push_second,
    input logic                                       cands_valid,
    input logic                                       chain_done,
    input logic                                       write_valid,
    input logic [   NOISE_COUNT_W-1:0]                old_count,
    input logic [   NOISE_COUNT_W-1:0]                new_count,
    input logic                                       write_last,
    input logic                                       armed_before,
    input logic                                       noise_mode,
    input logic                                       armed_after,
    input logic                                       crossed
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

  // SLOT READ AFTER WRITE
  // A point reads its slot state on leaving stage A, so no older point of the
  // same slot may still be in stages B to E, whose write is still to come.
  for (genvar stage = 0; stage < 5; stage++) begin : g_order
    slot_written_first :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt)
        advance && a_valid |-> !(later_valid[stage] && later_slot[stage] == a_slot))
    else $error("slot state read before the previous point of the slot wrote it");
  end

  // PIPELINE ADVANCE
  advance_matches_count :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      advance_copies == {ADVANCE_COPIES{queue_count <= DECISION_COUNT_W'(DECISION_DEPTH - 2)}})
  else $error("registered advance differs from the decision queue's room");

  // NOISE LEVEL
  // The count moves by one at most.
  noise_count_step :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt)
      write_valid && !write_last |-> new_count == old_count ||
      (new_count == old_count + 1'b1 && new_count <= NOISE_COUNT_W'(64)))
  else $error("noise level count out of step");

  no_early_arming :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt)
      write_valid && noise_mode && old_count < NOISE_COUNT_W'(NOISE_READY) && !armed_before && !crossed |->
      !armed_after)
  else $error("slot armed before its noise level was ready");

  // DECISION QUEUE
  decision_room :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt)
      push_first |-> queue_count + DECISION_COUNT_W'(push_second) < DECISION_COUNT_W'(DECISION_DEPTH))
  else $error("decision queue overflow");

  second_needs_first :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt) push_second |-> push_first)
  else $error("second decision pushed alone");

  // END OF SWEEP
  done_is_pulse :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt) chain_done |=> !chain_done)
  else $error("chain_done held for more than one cycle");

  done_when_empty :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt) chain_done |-> !cands_valid && queue_count == '0)
  else $error("chain_done with candidates still pending");

endmodule

bind lr_dip_detect lr_dip_detect_checker #(
    .SLOT_BITS       (SLOT_BITS),
    .DECISION_DEPTH  (DECISION_DEPTH),
    .DECISION_COUNT_W(DECISION_COUNT_W),
    .NOISE_COUNT_W   (NOISE_COUNT_W),
    .NOISE_READY     (NOISE_READY),
    .ADVANCE_COPIES  (ADVANCE_COPIES)
) u_lr_dip_detect_checker (
    .clk(clk),
    .rst_n(rst_n),
    .halt(job.halt),
    .advance(advance[AT_A]),
    .advance_copies(advance),
    .a_valid(a_valid),
    .a_slot(a_slot),
    .later_valid({e_valid, d_valid, s_valid, c_valid, b_valid}),
    .later_slot({
      e_point.slot[SLOT_BITS-1:0],
      d_point.slot[SLOT_BITS-1:0],
      s_point.slot[SLOT_BITS-1:0],
      c_point.slot[SLOT_BITS-1:0],
      b_point.slot[SLOT_BITS-1:0]
    }),
    .queue_count(queue_count),
    .push_first(u_queue.push_first),
    .push_second(u_queue.push_second),
    .cands_valid(cands.valid),
    .chain_done(chain_done),
    .write_valid(advance[AT_STATE] && e_valid),
    .old_count(e_state.noise_count),
    .new_count(next_state.noise_count),
    .write_last(e_point.last),
    .armed_before(e_state.armed),
    .noise_mode(thresh_noise),
    .armed_after(next_state.armed),
    .crossed(e_cross)
);
