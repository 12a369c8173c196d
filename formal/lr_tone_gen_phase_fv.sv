// Phase accumulator properties of the tone generator against a reference oscillator bank.
module lr_tone_gen_phase_fv
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 2,
    parameter int unsigned LANES = 2
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic [NUM_SLOTS-1:0]                           sweep_on,
    input logic [NUM_SLOTS-1:0][ FREQ_W-1:0]              sweep_freq,
    input logic [NUM_SLOTS-1:0]                           pulse_on,
    input logic [NUM_SLOTS-1:0][ FREQ_W-1:0]              pulse_freq,
    input logic [NUM_SLOTS-1:0][PHASE_W-1:0]              inc,
    input logic [NUM_SLOTS-1:0][  LANES-1:0][PHASE_W-1:0] phase
);

  // REFERENCE OSCILLATORS
  // Owner rule and phase update written from the numeric definition: the
  // owner's word is taken one cycle after it is presented, the base advances
  // by LANES increments a cycle, and lane k sits k increments past the base.
  logic [NUM_SLOTS-1:0][PHASE_W-1:0] ref_inc;
  logic [NUM_SLOTS-1:0][PHASE_W-1:0] ref_base;
  logic [NUM_SLOTS-1:0][LANES-1:0][PHASE_W-1:0] ref_phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_inc   <= '0;
      ref_base  <= '0;
      ref_phase <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (pulse_on[slot]) begin
          ref_inc[slot] <= pulse_freq[slot];
        end else if (sweep_on[slot]) begin
          ref_inc[slot] <= sweep_freq[slot];
        end
        ref_base[slot] <= ref_base[slot] + PHASE_W'(LANES) * ref_inc[slot];
        for (int lane = 0; lane < LANES; lane++) begin
          ref_phase[slot][lane] <= ref_base[slot] + PHASE_W'(lane) * ref_inc[slot];
        end
      end
    end
  end

  // HISTORY
  logic first_cycle = 1'b1;
  logic one_past_reset = 1'b0;
  logic two_past_reset = 1'b0;
  logic [NUM_SLOTS-1:0][PHASE_W-1:0] previous_phase;
  logic [NUM_SLOTS-1:0][PHASE_W-1:0] beat_inc;
  logic [NUM_SLOTS-1:0][PHASE_W-1:0] previous_inc;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    one_past_reset <= rst_n && !first_cycle;
    two_past_reset <= one_past_reset && rst_n;
    beat_inc <= inc;
    previous_inc <= beat_inc;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      previous_phase[slot] <= phase[slot][0];
    end
  end

  // PROPERTIES
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (!first_cycle && rst_n) begin
        assert (inc[slot] == ref_inc[slot]);
        for (int lane = 0; lane < LANES; lane++) begin
          assert (phase[slot][lane] == ref_phase[slot][lane]);
        end
      end
      if (two_past_reset && rst_n) begin
        assert (phase[slot][0] == previous_phase[slot] + PHASE_W'(LANES) * previous_inc[slot]);
        for (int lane = 1; lane < LANES; lane++) begin
          assert (phase[slot][lane] == phase[slot][0] + PHASE_W'(lane) * beat_inc[slot]);
        end
      end
    end
  end

endmodule

bind lr_tone_gen lr_tone_gen_phase_fv #(
    .NUM_SLOTS(NUM_SLOTS),
    .LANES(LANES)
) u_phase_fv (
    .clk(clk),
    .rst_n(rst_n),
    .sweep_on(sweep_tone.on),
    .sweep_freq(sweep_tone.freq),
    .pulse_on(pulse_tone.on),
    .pulse_freq(pulse_tone.freq),
    .inc(inc),
    .phase(phase)
);
