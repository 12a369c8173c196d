// Assertions on the demodulator integrators and its dump serializer.
module lr_demod_checker
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   flush,
    input logic                                   phasor_valid,
    input logic        [NUM_SLOTS-1:0]            sweep_owned,
    input logic        [NUM_SLOTS-1:0]            ctrl_slots,
    input logic                                   ctrl_acc_en,
    input logic        [NUM_SLOTS-1:0]            acq_acc_en,
    input logic                                   ctrl_dump,
    input logic                                   ctrl_busy,
    input logic                                   dump_valid,
    input logic                                   dump_ready,
    input logic        [   SLOT_W-1:0]            dump_slot,
    input logic        [NUM_SLOTS-1:0]            acc_update,
    input logic signed [NUM_SLOTS-1:0][ACC_W-1:0] acc_base_i,
    input logic signed [NUM_SLOTS-1:0][ACC_W-1:0] acc_base_q,
    input logic signed [NUM_SLOTS-1:0][ACC_W-1:0] addend_i,
    input logic signed [NUM_SLOTS-1:0][ACC_W-1:0] addend_q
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

  // PHASORS
  a_phasor_valid_in_dwell :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush)
      (ctrl_acc_en || acq_acc_en != '0) |-> phasor_valid)
  else $error("integration before the tone generator delivers phasors");

  // A sweep dwell on a slot the sweep side does not own happens when a readout takes the slot,
  // and the sequencer then measures the step again.
  c_dwell_on_foreign_slot :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush)
      ctrl_acc_en && (ctrl_slots & ~sweep_owned) != '0);

  // DUMP STREAM
  a_dump_not_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush) dump_valid |-> dump_ready)
  else $error("dump stream back-pressured");

  a_dump_ascending :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush) dump_valid && $past(
      dump_valid
  ) |-> dump_slot > $past(
      dump_slot
  ))
  else $error("dump slots out of order");

  a_dump_slot_in_range :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush)
      dump_valid |-> int'(dump_slot) < NUM_SLOTS)
  else $error("dump of a slot outside the build");

  a_no_dump_while_busy :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush) ctrl_dump |-> !ctrl_busy)
  else $error("point dump while the previous point is still serialized");

  // INTEGRATOR RANGE
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    logic signed [ACC_W:0] wide_i;
    logic signed [ACC_W:0] wide_q;

    assign wide_i = (ACC_W + 1)'($signed(acc_base_i[slot])) + (ACC_W + 1)'($signed(addend_i[slot]));
    assign wide_q = (ACC_W + 1)'($signed(acc_base_q[slot])) + (ACC_W + 1)'($signed(addend_q[slot]));

    a_acc_no_overflow :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
        acc_update[slot] |-> (wide_i[ACC_W] == wide_i[ACC_W-1]) && (wide_q[ACC_W] == wide_q[ACC_W-1]))
    else $error("slot %0d: integrator overflow", slot);
  end

endmodule

bind lr_demod lr_demod_checker #(
    .NUM_SLOTS(NUM_SLOTS)
) u_lr_demod_checker (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .phasor_valid(phasor.valid),
    .sweep_owned(phasor.sweep_owned),
    .ctrl_slots(ctrl.slots),
    .ctrl_acc_en(ctrl.acc_en),
    .acq_acc_en(acq.acc_en),
    .ctrl_dump(ctrl.dump),
    .ctrl_busy(ctrl.busy),
    .dump_valid(dump.valid),
    .dump_ready(dump.ready),
    .dump_slot(dump.data.slot),
    .acc_update(acc_update),
    .acc_base_i(acc_base_i),
    .acc_base_q(acc_base_q),
    .addend_i(addend_i),
    .addend_q(addend_q)
);
