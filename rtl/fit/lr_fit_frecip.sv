// Floating-point reciprocal of the fit sequencer through the normalizer's reciprocal, eight cycles.
module lr_fit_frecip
  import lr_fit_pkg::*;
(
    input  logic       clk,
    input  logic       load,
    input  fit_float_t a,
    output fit_float_t result  // seven cycles after load, zero for a zero operand
);

  localparam int unsigned IN_W = 24;
  localparam int unsigned RECIP_W = 20;
  localparam int unsigned DELAY = 6;
  // 1 / (in / 2^23) = recip / 2^19, and the operand's mantissa carries 30 fraction bits
  localparam int RECIP_EXP = -(RECIP_W - 1) - (FLT_MANT_W - 2);

  // OPERAND
  // The magnitude is taken to 24 bits. Only -2^31 has a magnitude of 2^31,
  // which is one at the next exponent.
  logic        [   FLT_MANT_W:0] magnitude;
  logic        [       IN_W-1:0] in_mant;
  logic                          negative [DELAY+1];
  logic                          zero     [DELAY+1];
  logic signed [  FLT_EXP_W-1:0] exp      [DELAY+1];
  logic        [    RECIP_W-1:0] recip;

  assign magnitude = a.mant[FLT_MANT_W-1] ? -(FLT_MANT_W + 1)'(a.mant) : (FLT_MANT_W + 1)'(a.mant);

  always_ff @(posedge clk) begin
    if (load) begin
      negative[0] <= a.mant[FLT_MANT_W-1];
      zero[0]     <= (a.mant == '0);
      if (magnitude[FLT_MANT_W-1]) begin
        in_mant <= IN_W'(1) << (IN_W - 1);
        exp[0]  <= a.exp + FLT_EXP_W'(1);
      end else begin
        in_mant <= magnitude[FLT_MANT_W-2-:IN_W];
        exp[0]  <= a.exp;
      end
    end
  end

  for (genvar stage = 1; stage <= DELAY; stage++) begin : g_delay
    always_ff @(posedge clk) begin
      negative[stage] <= negative[stage-1];
      zero[stage]     <= zero[stage-1];
      exp[stage]      <= exp[stage-1];
    end
  end

  lr_norm_recip u_recip (
      .clk       (clk),
      .in_mant   (in_mant),
      .recip_mant(recip)
  );

  // RESULT
  // The reciprocal lies in (1/2, 1], and 1 itself is 2^30 at the next lower
  // exponent, or -2^31 for a negative operand.
  logic signed [FLT_EXP_W-1:0] result_exp;
  logic        [FLT_MANT_W-1:0] scaled;

  assign result_exp = FLT_EXP_W'(RECIP_EXP) - exp[DELAY];
  assign scaled     = FLT_MANT_W'(recip) << (FLT_MANT_W - RECIP_W);

  always_ff @(posedge clk) begin
    if (zero[DELAY]) begin
      result <= FLT_ZERO;
    end else if (recip[RECIP_W-1] && !negative[DELAY]) begin
      result <= '{mant: scaled >> 1, exp: result_exp - FLT_EXP_W'(FLT_MANT_W - RECIP_W - 1)};
    end else if (negative[DELAY]) begin
      result <= '{mant: -scaled, exp: result_exp - FLT_EXP_W'(FLT_MANT_W - RECIP_W)};
    end else begin
      result <= '{mant: scaled, exp: result_exp - FLT_EXP_W'(FLT_MANT_W - RECIP_W)};
    end
  end

endmodule
