// Slot read-after-write order, decision queue bound and end of sweep of the dip detector.
module lr_dip_detect_checker
  import lr_pkg::*;
#(
    parameter int unsigned SLOT_BITS = 4,
    parameter int unsigned DECISION_DEPTH = 4,
    parameter int unsigned DECISION_COUNT_W = 3
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       halt,
    input logic                                       advance,
    input logic                                       a_valid,
    input logic [       SLOT_BITS-1:0]                a_slot,
    input logic [                 3:0]                later_valid,  // stages B to E
    input logic [                 3:0][SLOT_BITS-1:0] later_slot,
    input logic [DECISION_COUNT_W-1:0]                queue_count,
    input logic                                       push_first,
    input logic                                       push_second,
    input logic                                       cands_valid,
    input logic                                       chain_done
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
  for (genvar stage = 0; stage < 4; stage++) begin : g_order
    slot_written_first :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt)
        advance && a_valid |-> !(later_valid[stage] && later_slot[stage] == a_slot))
    else $error("slot state read before the previous point of the slot wrote it");
  end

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
    .DECISION_COUNT_W(DECISION_COUNT_W)
) u_lr_dip_detect_checker (
    .clk(clk),
    .rst_n(rst_n),
    .halt(job.halt),
    .advance(advance),
    .a_valid(a_valid),
    .a_slot(a_slot),
    .later_valid({e_valid, d_valid, c_valid, b_valid}),
    .later_slot({
      e_point.slot[SLOT_BITS-1:0],
      d_point.slot[SLOT_BITS-1:0],
      c_point.slot[SLOT_BITS-1:0],
      b_point.slot[SLOT_BITS-1:0]
    }),
    .queue_count(queue_count),
    .push_first(u_queue.push_first),
    .push_second(u_queue.push_second),
    .cands_valid(cands.valid),
    .chain_done(chain_done)
);
