// Conversion of a fixed-point operand to the fit sequencer's floating point, four cycles.
module lr_fit_fload
  import lr_fit_pkg::*;
(
    input  logic                        clk,
    input  logic                        load,
    input  logic        [  FIXED_W-1:0] value,   // signed
    input  logic signed [FLT_EXP_W-1:0] exp,     // weight of the value's lowest bit
    output fit_float_t                  result   // three cycles after load
);

  logic        [  FIXED_W-1:0] held;
  logic        [  FIXED_W-1:0] counted;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  FIXED_W-1:0] shifted;  // only the top is the mantissa
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [          5:0] run;
  logic signed [FLT_EXP_W-1:0] weight [3];
  logic                        zero   [2];

  // LEADING SIGN BITS
  always_ff @(posedge clk) begin
    if (load) begin
      held      <= value;
      weight[0] <= exp;
    end
    counted   <= held;
    run       <= sign_run(held);
    zero[0]   <= (held == '0);
    weight[1] <= weight[0];
  end

  // SHIFT
  always_ff @(posedge clk) begin
    shifted   <= counted << run;
    zero[1]   <= zero[0];
    weight[2] <= weight[1] + FLT_EXP_W'(FIXED_W - FLT_MANT_W) - FLT_EXP_W'(run);
  end

  assign result = zero[1] ? FLT_ZERO : '{mant: shifted[FIXED_W-1-:FLT_MANT_W], exp: weight[2]};

endmodule
