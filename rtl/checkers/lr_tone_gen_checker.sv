// Assertions on the tone generator phase accumulators and slot ownership.
module lr_tone_gen_checker
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned LANES = 4
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic [NUM_SLOTS-1:0][PHASE_W-1:0]              inc,
    input logic [NUM_SLOTS-1:0][  LANES-1:0][PHASE_W-1:0] phase,
    input logic [NUM_SLOTS-1:0]                           sweep_owned,
    input logic [NUM_SLOTS-1:0][  AMP_W-1:0]              amp,
    input logic [NUM_SLOTS-1:0]                           pulse_on,
    input logic [NUM_SLOTS-1:0][  AMP_W-1:0]              pulse_amp,
    input logic                                           quiet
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

  localparam int unsigned LANE_SHIFT = $clog2(LANES);

  // BEAT INCREMENTS
  // The phase registers hold the beat that used the increment of the previous cycle.
  logic [NUM_SLOTS-1:0][PHASE_W-1:0] beat_inc;
  logic [NUM_SLOTS-1:0][PHASE_W-1:0] previous_phase;
  logic [NUM_SLOTS-1:0][PHASE_W-1:0] previous_inc;
  logic [1:0] warm;

  // A clock edge may come before the first reset in simulation, so the
  // warm-up count starts from zero rather than from the random start state.
  initial warm = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      warm <= '0;
    end else if (warm != 2'd3) begin
      warm <= warm + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    beat_inc <= inc;
    previous_inc <= beat_inc;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      previous_phase[slot] <= phase[slot][0];
    end
  end

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot

    // PHASE CONTINUITY
    // The formal flow reads single clocked expressions only, so it gets this form and skips the rest.
    a_phase_continuous_formal :
    assert property (@(posedge clk) !rst_n || warm != 2'd3 ||
        phase[slot][0] == previous_phase[slot] + (previous_inc[slot] << LANE_SHIFT));

`ifndef FORMAL
    a_phase_continuous :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) (warm == 2'd3) |-> phase[slot][0] == $past(
        phase[slot][0]
    ) + ($past(
        beat_inc[slot]
    ) << LANE_SHIFT))
    else $error("slot %0d: lane 0 phase jumped", slot);

    for (genvar lane = 1; lane < LANES; lane++) begin : g_lane
      a_lane_phase :
      assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
          (warm == 2'd3) |-> phase[slot][lane] == phase[slot][0] + PHASE_W'(lane) * beat_inc[slot])
      else $error("slot %0d lane %0d: phase is not the base plus its increments", slot, lane);
    end

    // OWNERSHIP
    a_owner_exclusive :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
        (warm != 2'd0) |-> !(sweep_owned[slot] && $past(
        pulse_on[slot]
    )))
    else $error("slot %0d: owned by both sides", slot);

    a_pulse_amplitude :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) (warm != 2'd0) && $past(
        pulse_on[slot]
    ) |-> amp[slot] == $past(
        pulse_amp[slot]
    ))
    else $error("slot %0d: pulse side owns the slot but its amplitude is not applied", slot);

    a_sweep_quiet :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
        (warm != 2'd0) && sweep_owned[slot] && !$past(
        quiet
    ) |-> amp[slot] == '0)
    else $error("slot %0d: sweep tone sounds outside quiet time", slot);
`endif
  end

endmodule

bind lr_tone_gen lr_tone_gen_checker #(
    .NUM_SLOTS(NUM_SLOTS),
    .LANES(LANES)
) u_lr_tone_gen_checker (
    .clk(clk),
    .rst_n(rst_n),
    .inc(inc),
    .phase(phase),
    .sweep_owned(sweep_owned),
    .amp(amp),
    .pulse_on(pulse_tone.on),
    .pulse_amp(pulse_tone.amp),
    .quiet(pulse_state.quiet)
);
