// Pulse-side weighted integration, in ADC port time.
interface lr_acq_if #(
    parameter int unsigned NUM_SLOTS = 16
);
  import lr_pkg::*;

  logic        [NUM_SLOTS-1:0]               acc_en;
  logic        [NUM_SLOTS-1:0]               acc_first;
  logic signed [NUM_SLOTS-1:0][WEIGHT_W-1:0] weight;
  logic        [NUM_SLOTS-1:0]               dump;
  logic        [NUM_SLOTS-1:0]               result_valid;
  logic signed [NUM_SLOTS-1:0][   ACC_W-1:0] result_i;
  logic signed [NUM_SLOTS-1:0][   ACC_W-1:0] result_q;

  modport source(
      output acc_en,
      output acc_first,
      output weight,
      output dump,
      input result_valid,
      input result_i,
      input result_q
  );
  modport sink(
      input acc_en,
      input acc_first,
      input weight,
      input dump,
      output result_valid,
      output result_i,
      output result_q
  );
endinterface
