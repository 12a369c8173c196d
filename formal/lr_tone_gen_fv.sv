// Formal harness of the tone generator with free tone requests on both sides.
module lr_tone_gen_fv
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 2,
    parameter int unsigned LANES = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_SLOTS-1:0]              sweep_on,
    input logic [NUM_SLOTS-1:0][ FREQ_W-1:0] sweep_freq,
    input logic [NUM_SLOTS-1:0][  AMP_W-1:0] sweep_amp,
    input logic [NUM_SLOTS-1:0][ATTEN_W-1:0] sweep_atten,
    input logic [NUM_SLOTS-1:0]              pulse_on,
    input logic [NUM_SLOTS-1:0][ FREQ_W-1:0] pulse_freq,
    input logic [NUM_SLOTS-1:0][  AMP_W-1:0] pulse_amp,
    input logic [NUM_SLOTS-1:0][ATTEN_W-1:0] pulse_atten,
    input logic                              quiet
);

  // RESET SEQUENCE
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // UNIT
  lr_tone_src_if #(.NUM_SLOTS(NUM_SLOTS)) sweep_tone ();
  lr_tone_src_if #(.NUM_SLOTS(NUM_SLOTS)) pulse_tone ();
  lr_pulse_state_if #(.NUM_SLOTS(NUM_SLOTS)) pulse_state ();
  lr_phasor_if #(
      .NUM_SLOTS(NUM_SLOTS),
      .LANES(LANES)
  ) phasor ();

  assign sweep_tone.on = sweep_on;
  assign sweep_tone.freq = sweep_freq;
  assign sweep_tone.amp = sweep_amp;
  assign sweep_tone.atten = sweep_atten;
  assign pulse_tone.on = pulse_on;
  assign pulse_tone.freq = pulse_freq;
  assign pulse_tone.amp = pulse_amp;
  assign pulse_tone.atten = pulse_atten;
  assign pulse_state.busy = '0;
  assign pulse_state.quiet = quiet;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES*SAMPLE_W-1:0] dac_i;
  logic [LANES*SAMPLE_W-1:0] dac_q;
  logic                      dac_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  lr_tone_gen #(
      .NUM_SLOTS(NUM_SLOTS),
      .LANES(LANES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_tone(sweep_tone),
      .pulse_tone(pulse_tone),
      .pulse_state(pulse_state),
      .phasor(phasor),
      .dac_i(dac_i),
      .dac_q(dac_q),
      .dac_valid(dac_valid)
  );

endmodule
