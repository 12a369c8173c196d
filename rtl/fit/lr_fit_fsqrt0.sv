// First guess of a square root for the fit sequencer's Newton steps, four cycles.
module lr_fit_fsqrt0
  import lr_fit_pkg::*;
(
    input  logic       clk,
    input  logic       load,
    input  fit_float_t a,
    output fit_float_t result  // three cycles after load
);

  // With a = x 2^k and x in [1, 2), the guess is (x + 1) / 2 * 2^(k / 2) for
  // an even k, and (2x + 1) / 2 * 2^((k - 1) / 2) for an odd one. It is within
  // 25% of the root, so that three Newton steps reach the mantissa's width.
  localparam int unsigned FRAC = FLT_MANT_W - 2;

  logic signed [FLT_EXP_W-1:0] power;
  logic signed [FLT_EXP_W-1:0] power_even;  // power or power - 1, halved
  logic signed [FLT_EXP_W-1:0] half_power;
  logic        [ FLT_MANT_W:0] odd_sum;
  fit_float_t                  guess;
  fit_float_t                  held    [3];

  assign power      = a.exp + FLT_EXP_W'(FRAC);
  assign power_even = {power[FLT_EXP_W-1:1], 1'b0};
  assign half_power = power_even >>> 1;
  assign odd_sum = (FLT_MANT_W + 1)'(a.mant) + ((FLT_MANT_W + 1)'(1) << (FRAC - 1));

  always_comb begin
    if (a.mant[FLT_MANT_W-1] || a.mant == '0) begin
      guess = FLT_ZERO;
    end else if (!power[0]) begin
      guess = '{
          mant: (a.mant >>> 1) + (FLT_MANT_W'(1) << (FRAC - 1)),
          exp: half_power - FLT_EXP_W'(FRAC)
      };
    end else if (odd_sum[FLT_MANT_W-1]) begin
      guess = '{mant: odd_sum[FLT_MANT_W:1], exp: half_power - FLT_EXP_W'(FRAC - 1)};
    end else begin
      guess = '{mant: odd_sum[FLT_MANT_W-1:0], exp: half_power - FLT_EXP_W'(FRAC)};
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      held[0] <= guess;
    end
    held[1] <= held[0];
    held[2] <= held[1];
  end

  assign result = held[2];

endmodule
