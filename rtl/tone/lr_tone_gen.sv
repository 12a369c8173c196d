// Tone bank with one phase-continuous NCO per slot and the summed DAC stream.
module lr_tone_gen
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned LANES = 4
) (
    input logic clk,
    input logic rst_n,

    lr_tone_src_if.sink    sweep_tone,
    lr_tone_src_if.sink    pulse_tone,
    lr_pulse_state_if.sink pulse_state,
    lr_phasor_if.source    phasor,

    output logic [LANES*SAMPLE_W-1:0] dac_i,
    output logic [LANES*SAMPLE_W-1:0] dac_q,
    output logic                      dac_valid
);

  localparam int unsigned LATENCY = 8;  // tone inputs to the DAC port
  localparam int unsigned LANE_SHIFT = $clog2(LANES);
  localparam int unsigned SCALED_W = AMP_W + UNIT_W + MAX_ATTEN;
  localparam int unsigned AMP_DELAY = 2;  // select stage to the scaling operands
  localparam int unsigned UNIT_DELAY = 4;  // unit phasor to the DAC port
  localparam int unsigned OWNER_DELAY = LATENCY - 1;

  // OWNER SELECT
  logic [NUM_SLOTS-1:0][PHASE_W-1:0] inc;
  logic [NUM_SLOTS-1:0][AMP_W-1:0] amp;
  logic [NUM_SLOTS-1:0][ATTEN_W-1:0] atten;
  logic [NUM_SLOTS-1:0] sweep_owned;

  logic [NUM_SLOTS-1:0][FREQ_W-1:0] freq_next;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (pulse_tone.on[slot]) begin
        freq_next[slot] = pulse_tone.freq[slot];
      end else if (sweep_tone.on[slot]) begin
        freq_next[slot] = sweep_tone.freq[slot];
      end else begin
        freq_next[slot] = inc[slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inc         <= '0;
      amp         <= '0;
      atten       <= '0;
      sweep_owned <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        inc[slot] <= freq_next[slot];
        sweep_owned[slot] <= sweep_tone.on[slot] && !pulse_tone.on[slot];
        if (pulse_tone.on[slot]) begin
          amp[slot]   <= pulse_tone.amp[slot];
          atten[slot] <= pulse_tone.atten[slot];
        end else if (sweep_tone.on[slot]) begin
          amp[slot]   <= pulse_state.quiet ? sweep_tone.amp[slot] : '0;
          atten[slot] <= sweep_tone.atten[slot];
        end else begin
          amp[slot] <= '0;
        end
      end
    end
  end

  // LANE OFFSETS
  // The lane offsets k*inc are registered beside inc, so each lane phase
  // takes a single adder after the base.
  logic [NUM_SLOTS-1:0][LANES-1:0][PHASE_W-1:0] lane_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_offset <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          lane_offset[slot][lane] <= lane_phase('0, freq_next[slot], lane);
        end
      end
    end
  end

  // PHASE ACCUMULATORS
  // Each oscillator lane adds its own phase from the base and its offset, one
  // cycle ahead of the phase registers, which hold the beat's phase for the
  // checks.
  logic [NUM_SLOTS-1:0][PHASE_W-1:0] base;
  logic [NUM_SLOTS-1:0][LANES-1:0][PHASE_W-1:0] phase_next;
  logic [NUM_SLOTS-1:0][LANES-1:0][PHASE_W-1:0] phase;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        phase_next[slot][lane] = base[slot] + lane_offset[slot][lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base  <= '0;
      phase <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        base[slot] <= base[slot] + (inc[slot] << LANE_SHIFT);
      end
      phase <= phase_next;
    end
  end

  // UNIT PHASORS
  // The values ahead of the phasor registers feed the operand registers of
  // the scaling multipliers, so each multiplier loads a copy of its own.
  logic signed [NUM_SLOTS-1:0][LANES-1:0][UNIT_W-1:0] unit_cosine;
  logic signed [NUM_SLOTS-1:0][LANES-1:0][UNIT_W-1:0] unit_sine;
  logic signed [NUM_SLOTS-1:0][LANES-1:0][UNIT_W-1:0] cosine_next;
  logic signed [NUM_SLOTS-1:0][LANES-1:0][UNIT_W-1:0] sine_next;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot_nco
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      lr_nco_lane u_nco (
          .clk(clk),
          .base(base[slot]),
          .offset(lane_offset[slot][lane]),
          .cosine(unit_cosine[slot][lane]),
          .sine(unit_sine[slot][lane]),
          .cosine_next(cosine_next[slot][lane]),
          .sine_next(sine_next[slot][lane])
      );
    end
  end

  // AMPLITUDE ALIGNMENT
  logic [AMP_DELAY-1:0][NUM_SLOTS-1:0][  AMP_W-1:0] amp_pipe;
  logic [AMP_DELAY-1:0][NUM_SLOTS-1:0][ATTEN_W-1:0] atten_pipe;

  always_ff @(posedge clk) begin
    amp_pipe   <= {amp_pipe[AMP_DELAY-2:0], amp};
    atten_pipe <= {atten_pipe[AMP_DELAY-2:0], atten};
  end

  // SCALING
  logic signed [LANES-1:0][NUM_SLOTS-1:0][SCALED_W-1:0] scaled_i;
  logic signed [LANES-1:0][NUM_SLOTS-1:0][SCALED_W-1:0] scaled_q;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot_scale
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      lr_tone_scale u_scale (
          .clk(clk),
          .amp(amp_pipe[AMP_DELAY-1][slot]),
          .atten(atten_pipe[AMP_DELAY-1][slot]),
          .cosine(cosine_next[slot][lane]),
          .sine(sine_next[slot][lane]),
          .scaled_i(scaled_i[lane][slot]),
          .scaled_q(scaled_q[lane][slot])
      );
    end
  end

  // FILL AFTER RESET
  logic [LATENCY-1:0] fill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill <= '0;
    end else begin
      fill <= {fill[LATENCY-2:0], 1'b1};
    end
  end

  // The sums clear in the reset cycle itself, because the fill register still
  // holds its old value at that edge and a reset may last one cycle only.
  logic sum_enable;

  assign sum_enable = rst_n && fill[LATENCY-2];

  // SLOT SUMS
  logic [LANES-1:0] saturated_i;
  logic [LANES-1:0] saturated_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_sum
    lr_dac_sum #(
        .NUM_SLOTS(NUM_SLOTS)
    ) u_sum_i (
        .clk(clk),
        .enable(sum_enable),
        .scaled(scaled_i[lane]),
        .sample(dac_i[lane*SAMPLE_W+:SAMPLE_W]),
        .saturated(saturated_i[lane])
    );

    lr_dac_sum #(
        .NUM_SLOTS(NUM_SLOTS)
    ) u_sum_q (
        .clk(clk),
        .enable(sum_enable),
        .scaled(scaled_q[lane]),
        .sample(dac_q[lane*SAMPLE_W+:SAMPLE_W]),
        .saturated(saturated_q[lane])
    );
  end

  assign dac_valid = fill[LATENCY-1];

  // PHASORS OF THE BEAT ON THE PORT
  logic signed [UNIT_DELAY-1:0][NUM_SLOTS-1:0][LANES-1:0][UNIT_W-1:0] cosine_pipe;
  logic signed [UNIT_DELAY-1:0][NUM_SLOTS-1:0][LANES-1:0][UNIT_W-1:0] sine_pipe;
  logic [OWNER_DELAY-1:0][NUM_SLOTS-1:0] owned_pipe;

  always_ff @(posedge clk) begin
    cosine_pipe <= {cosine_pipe[UNIT_DELAY-2:0], unit_cosine};
    sine_pipe   <= {sine_pipe[UNIT_DELAY-2:0], unit_sine};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_pipe <= '0;
    end else begin
      owned_pipe <= {owned_pipe[OWNER_DELAY-2:0], sweep_owned};
    end
  end

  assign phasor.valid       = dac_valid;
  assign phasor.cosine      = cosine_pipe[UNIT_DELAY-1];
  assign phasor.sine        = sine_pipe[UNIT_DELAY-1];
  assign phasor.clip        = |{saturated_i, saturated_q};
  assign phasor.sweep_owned = owned_pipe[OWNER_DELAY-1];

  // Lane k is the base plus k increments, added as shifted copies to keep a multiplier out.
  function automatic logic [PHASE_W-1:0] lane_phase(logic [PHASE_W-1:0] start,
                                                    logic [PHASE_W-1:0] step, int unsigned lane);
    logic [PHASE_W-1:0] sum;
    sum = start;
    for (int bit_index = 0; bit_index < LANE_SHIFT; bit_index++) begin
      if (lane[bit_index]) begin
        sum = sum + (step << bit_index);
      end
    end
    return sum;
  endfunction

endmodule
