// Tone generator with flat ports, for layout.
module lr_tone_gen_wrap
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned LANES = 4
) (
    input logic clk,
    input logic rst_n,
    output logic [LANES*SAMPLE_W-1:0] dac_i,
    output logic [LANES*SAMPLE_W-1:0] dac_q,
    output logic dac_valid,

    input logic [NUM_SLOTS-1:0] sweep_tone_on,
    input logic [NUM_SLOTS-1:0][FREQ_W-1:0] sweep_tone_freq,
    input logic [NUM_SLOTS-1:0][AMP_W-1:0] sweep_tone_amp,
    input logic [NUM_SLOTS-1:0][ATTEN_W-1:0] sweep_tone_atten,

    input logic [NUM_SLOTS-1:0] pulse_tone_on,
    input logic [NUM_SLOTS-1:0][FREQ_W-1:0] pulse_tone_freq,
    input logic [NUM_SLOTS-1:0][AMP_W-1:0] pulse_tone_amp,
    input logic [NUM_SLOTS-1:0][ATTEN_W-1:0] pulse_tone_atten,

    input logic [NUM_SLOTS-1:0] pulse_state_busy,
    input logic pulse_state_quiet,

    output logic phasor_valid,
    output logic signed [NUM_SLOTS-1:0][LANES-1:0][UNIT_W-1:0] phasor_cosine,
    output logic signed [NUM_SLOTS-1:0][LANES-1:0][UNIT_W-1:0] phasor_sine,
    output logic phasor_clip,
    output logic [NUM_SLOTS-1:0] phasor_sweep_owned
);

  // INTERFACES
  lr_tone_src_if #(.NUM_SLOTS(NUM_SLOTS)) sweep_tone_if ();
  lr_tone_src_if #(.NUM_SLOTS(NUM_SLOTS)) pulse_tone_if ();
  lr_pulse_state_if #(.NUM_SLOTS(NUM_SLOTS)) pulse_state_if ();
  lr_phasor_if #(
      .NUM_SLOTS(NUM_SLOTS),
      .LANES    (LANES)
  ) phasor_if ();

  assign sweep_tone_if.on = sweep_tone_on;
  assign sweep_tone_if.freq = sweep_tone_freq;
  assign sweep_tone_if.amp = sweep_tone_amp;
  assign sweep_tone_if.atten = sweep_tone_atten;

  assign pulse_tone_if.on = pulse_tone_on;
  assign pulse_tone_if.freq = pulse_tone_freq;
  assign pulse_tone_if.amp = pulse_tone_amp;
  assign pulse_tone_if.atten = pulse_tone_atten;

  assign pulse_state_if.busy = pulse_state_busy;
  assign pulse_state_if.quiet = pulse_state_quiet;

  assign phasor_valid = phasor_if.valid;
  assign phasor_cosine = phasor_if.cosine;
  assign phasor_sine = phasor_if.sine;
  assign phasor_clip = phasor_if.clip;
  assign phasor_sweep_owned = phasor_if.sweep_owned;

  // TONE GENERATOR
  lr_tone_gen #(
      .NUM_SLOTS(NUM_SLOTS),
      .LANES(LANES)
  ) u_tone_gen (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_tone(sweep_tone_if),
      .pulse_tone(pulse_tone_if),
      .pulse_state(pulse_state_if),
      .phasor(phasor_if),
      .dac_i(dac_i),
      .dac_q(dac_q),
      .dac_valid(dac_valid)
  );

endmodule
