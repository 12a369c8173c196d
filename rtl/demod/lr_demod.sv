// Demodulator array with one mixer and 50-bit integrator per slot, shared by sweep points and readout windows.
module lr_demod
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned LANES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [LANES*SAMPLE_W-1:0] adc_i,
    input logic [LANES*SAMPLE_W-1:0] adc_q,
    input logic [         LANES-1:0] adc_over,
    input logic                      adc_valid,

    lr_phasor_if.sink     phasor,
    lr_demod_ctrl_if.sink ctrl,
    lr_acq_if.sink        acq,
    lr_stream_if.source   dump
);

  localparam int unsigned PRODUCT_W = SAMPLE_W + UNIT_W;
  localparam int unsigned MIX_W = PRODUCT_W + 1;
  localparam int unsigned LANE_SHIFT = $clog2(LANES);
  localparam int unsigned LANE_TOTAL_W = MIX_W + LANE_SHIFT;
  localparam int unsigned WEIGHTED_W = LANE_SUM_W + WEIGHT_W;
  localparam int unsigned DROP = (LANES == 4) ? 10 : 9;  // readout lane sum rounding
  localparam logic signed [LANE_TOTAL_W-1:0] ROUND_BIAS = LANE_TOTAL_W'(1) <<< (DROP - 1);
  localparam int unsigned SWEEP_DELAY = 4;  // port register to the integrator
  localparam int unsigned PULSE_DELAY = 6;
  localparam int unsigned WEIGHT_DELAY = SWEEP_DELAY - 1;  // to the weight operand registers

  // PORT REGISTERS
  // The ADC samples and the phasors go straight from the ports to the
  // operand registers of the mixing multipliers, which are the port
  // registers of the data path.
  logic [LANES-1:0] over;
  logic sample_valid;
  logic clip;

  logic [NUM_SLOTS-1:0] sweep_slots;
  logic flag_first;
  logic flag_en;
  logic sweep_first;
  logic sweep_en;
  logic sweep_dump;
  logic signed [EXP_W-1:0] exp_adjust;

  logic [NUM_SLOTS-1:0] pulse_en;
  logic [NUM_SLOTS-1:0] pulse_first;
  logic signed [NUM_SLOTS-1:0][WEIGHT_W-1:0] weight;
  logic [NUM_SLOTS-1:0] pulse_dump;

  always_ff @(posedge clk) begin
    exp_adjust <= ctrl.exp_adjust;
    weight     <= acq.weight;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      over         <= '0;
      sample_valid <= 1'b0;
      clip         <= 1'b0;
      sweep_slots  <= '0;
      flag_first   <= 1'b0;
      flag_en      <= 1'b0;
      sweep_first  <= 1'b0;
      sweep_en     <= 1'b0;
      sweep_dump   <= 1'b0;
      pulse_en     <= '0;
      pulse_first  <= '0;
      pulse_dump   <= '0;
    end else begin
      over         <= adc_over;
      sample_valid <= adc_valid;
      clip         <= phasor.clip;
      sweep_slots  <= ctrl.slots;
      flag_first   <= ctrl.flag_first;
      flag_en      <= ctrl.flag_en;
      sweep_first  <= ctrl.acc_first;
      sweep_en     <= ctrl.acc_en;
      sweep_dump   <= ctrl.dump && !flush;
      pulse_en     <= acq.acc_en;
      pulse_first  <= acq.acc_first;
      pulse_dump   <= acq.dump;
    end
  end

  // POINT FLAGS
  point_flags_t beat_flags;
  point_flags_t flags;
  point_flags_t flags_next;
  point_flags_t dump_flags;
  logic [NUM_SLOTS-1:0] dump_slots;
  logic signed [EXP_W-1:0] dump_exp;

  always_comb begin
    beat_flags          = '0;
    beat_flags.adc_over = (over != '0) && sweep_en && sample_valid;
    beat_flags.gap      = sweep_en && !sample_valid;
    beat_flags.dac_clip = clip && flag_en;
    flags_next          = (flag_first ? point_flags_t'('0) : flags) | beat_flags;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      flags <= '0;
    end else begin
      flags <= flags_next;
    end
  end

  // Point settings are taken when the dump passes the port, because the next point may clear the
  // flags before the integrators catch up.
  always_ff @(posedge clk) begin
    if (sweep_dump) begin
      dump_flags <= flags_next;
      dump_slots <= sweep_slots;
      dump_exp   <= exp_adjust;
    end
  end

  // MIXING
  logic signed [NUM_SLOTS-1:0][LANES-1:0][PRODUCT_W-1:0] i_cos;
  logic signed [NUM_SLOTS-1:0][LANES-1:0][PRODUCT_W-1:0] q_sin;
  logic signed [NUM_SLOTS-1:0][LANES-1:0][PRODUCT_W-1:0] q_cos;
  logic signed [NUM_SLOTS-1:0][LANES-1:0][PRODUCT_W-1:0] i_sin;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot_mix
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      lr_demod_mix u_mix (
          .clk(clk),
          .x_i(adc_i[lane*SAMPLE_W+:SAMPLE_W]),
          .x_q(adc_q[lane*SAMPLE_W+:SAMPLE_W]),
          .cosine(phasor.cosine[slot][lane]),
          .sine(phasor.sine[slot][lane]),
          .i_cos(i_cos[slot][lane]),
          .q_sin(q_sin[slot][lane]),
          .q_cos(q_cos[slot][lane]),
          .i_sin(i_sin[slot][lane])
      );
    end
  end

  // LANE SUMS
  // The first stage after the products adds the two products of each mixer
  // output for a pair of lanes, as one adder tree with a single carry chain.
  // The second level has a stage of its own.
  logic signed [NUM_SLOTS-1:0][MAX_LANES/2-1:0][LANE_TOTAL_W-1:0] lane_pair_i;
  logic signed [NUM_SLOTS-1:0][MAX_LANES/2-1:0][LANE_TOTAL_W-1:0] lane_pair_q;
  logic signed [NUM_SLOTS-1:0][LANE_TOTAL_W-1:0] lane_total_i;
  logic signed [NUM_SLOTS-1:0][LANE_TOTAL_W-1:0] lane_total_q;
  logic signed [NUM_SLOTS-1:0][LANE_SUM_W-1:0] lane_rounded_i;
  logic signed [NUM_SLOTS-1:0][LANE_SUM_W-1:0] lane_rounded_q;
  logic signed [NUM_SLOTS-1:0][LANES-1:0][MIX_W-1:0] mixed_i;
  logic signed [NUM_SLOTS-1:0][LANES-1:0][MIX_W-1:0] mixed_q;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        mixed_i[slot][lane] = MIX_W'($signed(i_cos[slot][lane])) + MIX_W'($signed(q_sin[slot][lane]));
        mixed_q[slot][lane] = MIX_W'($signed(q_cos[slot][lane])) - MIX_W'($signed(i_sin[slot][lane]));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      lane_pair_i[slot] <= lane_pairs(mixed_i[slot]);
      lane_pair_q[slot] <= lane_pairs(mixed_q[slot]);
    end
  end

  // The rounded readout lane sum goes to the weight multipliers' own operand
  // registers, which take the place of a register stage here.
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      lane_total_i[slot] <= lane_pair_i[slot][0] + lane_pair_i[slot][1];
      lane_total_q[slot] <= lane_pair_q[slot][0] + lane_pair_q[slot][1];
    end
  end

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      lane_rounded_i[slot] = round_lanes(lane_pair_i[slot]);
      lane_rounded_q[slot] = round_lanes(lane_pair_q[slot]);
    end
  end

  // READOUT WEIGHTS
  logic signed [WEIGHT_DELAY-1:0][NUM_SLOTS-1:0][WEIGHT_W-1:0] weight_pipe;
  logic signed [NUM_SLOTS-1:0][WEIGHTED_W-1:0] weighted_i;
  logic signed [NUM_SLOTS-1:0][WEIGHTED_W-1:0] weighted_q;

  // A beat without adc_valid is weighted by zero, so a window still clears
  // its integrator on the first beat and sums only its valid beats.
  always_ff @(posedge clk) begin
    weight_pipe <= {weight_pipe[WEIGHT_DELAY-2:0], sample_valid ? weight : '0};
  end

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot_weight
    lr_demod_weight u_weight_i (
        .clk(clk),
        .rounded(lane_rounded_i[slot]),
        .weight(weight_pipe[WEIGHT_DELAY-1][slot]),
        .weighted(weighted_i[slot])
    );

    lr_demod_weight u_weight_q (
        .clk(clk),
        .rounded(lane_rounded_q[slot]),
        .weight(weight_pipe[WEIGHT_DELAY-1][slot]),
        .weighted(weighted_q[slot])
    );
  end

  // CONTROL ALIGNMENT
  logic [SWEEP_DELAY-1:0][NUM_SLOTS-1:0] sweep_en_pipe;
  logic [SWEEP_DELAY-1:0] sweep_first_pipe;
  logic [SWEEP_DELAY-1:0] sweep_dump_pipe;
  logic [PULSE_DELAY-1:0][NUM_SLOTS-1:0] pulse_en_pipe;
  logic [PULSE_DELAY-1:0][NUM_SLOTS-1:0] pulse_first_pipe;
  logic [PULSE_DELAY-1:0][NUM_SLOTS-1:0] pulse_dump_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_en_pipe    <= '0;
      sweep_first_pipe <= '0;
      sweep_dump_pipe  <= '0;
      pulse_en_pipe    <= '0;
      pulse_first_pipe <= '0;
      pulse_dump_pipe  <= '0;
    end else begin
      sweep_en_pipe <= {
        sweep_en_pipe[SWEEP_DELAY-2:0], sweep_slots & {NUM_SLOTS{sweep_en && sample_valid}}
      };
      sweep_first_pipe <= {sweep_first_pipe[SWEEP_DELAY-2:0], sweep_first};
      sweep_dump_pipe <= flush ? '0 : {sweep_dump_pipe[SWEEP_DELAY-2:0], sweep_dump};
      pulse_en_pipe <= {pulse_en_pipe[PULSE_DELAY-2:0], pulse_en};
      pulse_first_pipe <= {pulse_first_pipe[PULSE_DELAY-2:0], pulse_first};
      pulse_dump_pipe <= {pulse_dump_pipe[PULSE_DELAY-2:0], pulse_dump};
    end
  end

  // INTEGRATORS
  // A readout window takes precedence over a sweep point on the same slot. The sweep side only
  // measures in quiet time and restarts a step that overlapped a window, so the lost point is
  // measured again.
  logic [NUM_SLOTS-1:0] acc_update;
  logic [NUM_SLOTS-1:0] acc_load;
  logic signed [NUM_SLOTS-1:0][ACC_W-1:0] acc_base_i;
  logic signed [NUM_SLOTS-1:0][ACC_W-1:0] acc_base_q;
  logic signed [NUM_SLOTS-1:0][ACC_W-1:0] addend_i;
  logic signed [NUM_SLOTS-1:0][ACC_W-1:0] addend_q;
  logic signed [NUM_SLOTS-1:0][ACC_W-1:0] acc_next_i;
  logic signed [NUM_SLOTS-1:0][ACC_W-1:0] acc_next_q;
  logic signed [NUM_SLOTS-1:0][ACC_W-1:0] acc_i;
  logic signed [NUM_SLOTS-1:0][ACC_W-1:0] acc_q;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (pulse_en_pipe[PULSE_DELAY-1][slot]) begin
        acc_update[slot] = 1'b1;
        acc_load[slot]   = pulse_first_pipe[PULSE_DELAY-1][slot];
        addend_i[slot]   = ACC_W'($signed(weighted_i[slot]));
        addend_q[slot]   = ACC_W'($signed(weighted_q[slot]));
      end else begin
        acc_update[slot] = sweep_en_pipe[SWEEP_DELAY-1][slot];
        acc_load[slot]   = sweep_first_pipe[SWEEP_DELAY-1];
        addend_i[slot]   = ACC_W'($signed(lane_total_i[slot]));
        addend_q[slot]   = ACC_W'($signed(lane_total_q[slot]));
      end
      acc_base_i[slot] = acc_load[slot] ? '0 : acc_i[slot];
      acc_base_q[slot] = acc_load[slot] ? '0 : acc_q[slot];
      acc_next_i[slot] = acc_update[slot] ? acc_base_i[slot] + addend_i[slot] : acc_i[slot];
      acc_next_q[slot] = acc_update[slot] ? acc_base_q[slot] + addend_q[slot] : acc_q[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_i <= '0;
      acc_q <= '0;
    end else begin
      acc_i <= acc_next_i;
      acc_q <= acc_next_q;
    end
  end

  // READOUT RESULTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acq.result_valid <= '0;
    end else begin
      acq.result_valid <= pulse_dump_pipe[PULSE_DELAY-1];
    end
  end

  assign acq.result_i = acc_i;
  assign acq.result_q = acc_q;

  // POINT DUMP
  logic serializer_busy;

  lr_demod_dump #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_dump (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .capture(sweep_dump_pipe[SWEEP_DELAY-1] && !flush),
      .acc_i(acc_next_i),
      .acc_q(acc_next_q),
      .slots(dump_slots),
      .flags(dump_flags),
      .exp_adjust(dump_exp),
      .out_valid(dump.valid),
      .out_data(dump.data),
      .busy(serializer_busy)
  );

  assign ctrl.busy = sweep_dump || (sweep_dump_pipe != '0) || serializer_busy;

  // Readout lane sum rounded half up to 24 bits.
  function automatic logic signed [LANE_SUM_W-1:0] round_lanes(
      logic signed [MAX_LANES/2-1:0][LANE_TOTAL_W-1:0] pairs);
    logic signed [LANE_TOTAL_W-1:0] biased;
    biased = $signed(pairs[0]) + $signed(pairs[1]) + ROUND_BIAS;
    return LANE_SUM_W'(biased >>> DROP);
  endfunction

  // Lane pairs of one slot, the upper pair zero in the small build.
  function automatic logic signed [MAX_LANES/2-1:0][LANE_TOTAL_W-1:0] lane_pairs(
      logic signed [LANES-1:0][MIX_W-1:0] mixed);
    logic signed [  MAX_LANES-1:0][LANE_TOTAL_W-1:0] padded;
    logic signed [MAX_LANES/2-1:0][LANE_TOTAL_W-1:0] pairs;
    padded = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      padded[lane] = LANE_TOTAL_W'($signed(mixed[lane]));
    end
    for (int pair = 0; pair < MAX_LANES / 2; pair++) begin
      pairs[pair] = padded[2*pair] + padded[2*pair+1];
    end
    return pairs;
  endfunction

endmodule
