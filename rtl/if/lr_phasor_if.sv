// Unit phasors of every slot and lane, aligned with the DAC beat on the port.
interface lr_phasor_if #(
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned LANES = 4
);
  import lr_pkg::*;

  logic                                               valid;
  logic signed [NUM_SLOTS-1:0][LANES-1:0][UNIT_W-1:0] cosine;
  logic signed [NUM_SLOTS-1:0][LANES-1:0][UNIT_W-1:0] sine;
  logic                                               clip;  // DAC clip on this beat
  logic        [NUM_SLOTS-1:0]                        sweep_owned;

  modport source(output valid, output cosine, output sine, output clip, output sweep_owned);
  modport sink(input valid, input cosine, input sine, input clip, input sweep_owned);
endinterface
