// Sweep-side integration control, in ADC port time.
interface lr_demod_ctrl_if #(
    parameter int unsigned NUM_SLOTS = 16
);
  import lr_pkg::*;

  logic        [NUM_SLOTS-1:0] slots;  // slots of the sweep side
  logic                        flag_first;  // clear the point's flag latches
  logic                        flag_en;  // latch flags of this beat
  logic                        acc_first;  // load instead of add
  logic                        acc_en;  // beat on the ADC port is in the dwell
  logic                        dump;  // the point is complete
  logic signed [    EXP_W-1:0] exp_adjust;  // attenuation minus log2 of repeats
  logic                        busy;  // serializer still draining

  modport source(
      output slots,
      output flag_first,
      output flag_en,
      output acc_first,
      output acc_en,
      output dump,
      output exp_adjust,
      input busy
  );
  modport sink(
      input slots,
      input flag_first,
      input flag_en,
      input acc_first,
      input acc_en,
      input dump,
      input exp_adjust,
      output busy
  );
endinterface
