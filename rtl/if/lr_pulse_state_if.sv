// Pulse-side occupancy seen by the sweep side, the tone generator and the tone table.
interface lr_pulse_state_if #(
    parameter int unsigned NUM_SLOTS = 16
);
  logic [NUM_SLOTS-1:0] busy;  // play active or acquisition issued and not ended
  logic                 quiet;  // sweep tones may sound

  modport source(output busy, output quiet);
  modport sink(input busy, input quiet);
endinterface
