// Per-slot tone request from one side to the tone generator.
interface lr_tone_src_if #(
    parameter int unsigned NUM_SLOTS = 16
);
  import lr_pkg::*;

  logic [NUM_SLOTS-1:0]              on;
  logic [NUM_SLOTS-1:0][ FREQ_W-1:0] freq;
  logic [NUM_SLOTS-1:0][  AMP_W-1:0] amp;
  logic [NUM_SLOTS-1:0][ATTEN_W-1:0] atten;

  modport source(output on, output freq, output amp, output atten);
  modport sink(input on, input freq, input amp, input atten);
endinterface
