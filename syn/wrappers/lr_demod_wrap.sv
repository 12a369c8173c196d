// Demodulator array with flat ports, for layout.
module lr_demod_wrap
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned LANES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [LANES*SAMPLE_W-1:0] adc_i,
    input logic [LANES*SAMPLE_W-1:0] adc_q,
    input logic [LANES-1:0] adc_over,
    input logic adc_valid,

    input logic phasor_valid,
    input logic signed [NUM_SLOTS-1:0][LANES-1:0][UNIT_W-1:0] phasor_cosine,
    input logic signed [NUM_SLOTS-1:0][LANES-1:0][UNIT_W-1:0] phasor_sine,
    input logic phasor_clip,
    input logic [NUM_SLOTS-1:0] phasor_sweep_owned,

    input logic [NUM_SLOTS-1:0] ctrl_slots,
    input logic ctrl_flag_first,
    input logic ctrl_flag_en,
    input logic ctrl_acc_first,
    input logic ctrl_acc_en,
    input logic ctrl_dump,
    input logic signed [EXP_W-1:0] ctrl_exp_adjust,
    output logic ctrl_busy,

    input logic [NUM_SLOTS-1:0] acq_acc_en,
    input logic [NUM_SLOTS-1:0] acq_acc_first,
    input logic signed [NUM_SLOTS-1:0][WEIGHT_W-1:0] acq_weight,
    input logic [NUM_SLOTS-1:0] acq_dump,
    output logic [NUM_SLOTS-1:0] acq_result_valid,
    output logic signed [NUM_SLOTS-1:0][ACC_W-1:0] acq_result_i,
    output logic signed [NUM_SLOTS-1:0][ACC_W-1:0] acq_result_q,

    output logic  dump_valid,
    input  logic  dump_ready,
    output dump_t dump_data
);

  // INTERFACES
  lr_phasor_if #(
      .NUM_SLOTS(NUM_SLOTS),
      .LANES    (LANES)
  ) phasor_if ();
  lr_demod_ctrl_if #(.NUM_SLOTS(NUM_SLOTS)) ctrl_if ();
  lr_acq_if #(.NUM_SLOTS(NUM_SLOTS)) acq_if ();
  lr_stream_if #(.T(dump_t)) dump_if ();

  assign phasor_if.valid = phasor_valid;
  assign phasor_if.cosine = phasor_cosine;
  assign phasor_if.sine = phasor_sine;
  assign phasor_if.clip = phasor_clip;
  assign phasor_if.sweep_owned = phasor_sweep_owned;

  assign ctrl_if.slots = ctrl_slots;
  assign ctrl_if.flag_first = ctrl_flag_first;
  assign ctrl_if.flag_en = ctrl_flag_en;
  assign ctrl_if.acc_first = ctrl_acc_first;
  assign ctrl_if.acc_en = ctrl_acc_en;
  assign ctrl_if.dump = ctrl_dump;
  assign ctrl_if.exp_adjust = ctrl_exp_adjust;
  assign ctrl_busy = ctrl_if.busy;

  assign acq_if.acc_en = acq_acc_en;
  assign acq_if.acc_first = acq_acc_first;
  assign acq_if.weight = acq_weight;
  assign acq_if.dump = acq_dump;
  assign acq_result_valid = acq_if.result_valid;
  assign acq_result_i = acq_if.result_i;
  assign acq_result_q = acq_if.result_q;

  assign dump_valid = dump_if.valid;
  assign dump_if.ready = dump_ready;
  assign dump_data = dump_if.data;

  // DEMODULATOR ARRAY
  lr_demod #(
      .NUM_SLOTS(NUM_SLOTS),
      .LANES(LANES)
  ) u_demod (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .adc_i(adc_i),
      .adc_q(adc_q),
      .adc_over(adc_over),
      .adc_valid(adc_valid),
      .phasor(phasor_if),
      .ctrl(ctrl_if),
      .acq(acq_if),
      .dump(dump_if)
  );

endmodule
