// Floating-point multiply of the fit sequencer, four cycles from operands to result.
module lr_fit_fmul
  import lr_fit_pkg::*;
(
    input  logic       clk,
    input  logic       load,
    input  fit_float_t a,
    input  fit_float_t b,
    output fit_float_t product  // three cycles after load, for the register file's write
);

  localparam int unsigned PRODUCT_W = 2 * FLT_MANT_W;

  logic signed [PRODUCT_W-1:0] full;
  logic signed [FLT_EXP_W-1:0] exp_sum [3];
  logic                        zero    [3];

  // Parts of at most 10 bits keep the partial products within the clock.
  lr_mul #(
      .A_W     (FLT_MANT_W),
      .B_W     (FLT_MANT_W),
      .P_W     (PRODUCT_W),
      .PART_MAX(10)
  ) u_mul (
      .clk (clk),
      .load(load),
      .a   (a.mant),
      .b   (b.mant),
      .p   (full)
  );

  // EXPONENT
  always_ff @(posedge clk) begin
    if (load) begin
      exp_sum[0] <= a.exp + b.exp;
      zero[0]    <= (a.mant == '0) || (b.mant == '0);
    end
    exp_sum[1] <= exp_sum[0];
    zero[1]    <= zero[0];
    exp_sum[2] <= exp_sum[1];
    zero[2]    <= zero[1];
  end

  // NORMALIZE
  // Two normalized mantissas give a product with one or two extra sign bits,
  // and none only for -2^31 times -2^31.
  always_comb begin
    if (zero[2]) begin
      product = FLT_ZERO;
    end else if (full[PRODUCT_W-1] != full[PRODUCT_W-2]) begin
      product = '{mant: full[PRODUCT_W-1-:FLT_MANT_W], exp: exp_sum[2] + FLT_EXP_W'(FLT_MANT_W)};
    end else if (full[PRODUCT_W-2] != full[PRODUCT_W-3]) begin
      product = '{mant: full[PRODUCT_W-2-:FLT_MANT_W], exp: exp_sum[2] + FLT_EXP_W'(FLT_MANT_W - 1)};
    end else begin
      product = '{mant: full[PRODUCT_W-3-:FLT_MANT_W], exp: exp_sum[2] + FLT_EXP_W'(FLT_MANT_W - 2)};
    end
  end

endmodule
