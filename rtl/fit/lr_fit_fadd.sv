// Floating-point add, subtract and compare of the fit sequencer, four cycles from operands to result.
module lr_fit_fadd
  import lr_fit_pkg::*;
(
    input  logic       clk,
    input  logic       load,
    input  logic       subtract,
    input  fit_float_t a,
    input  fit_float_t b,
    output fit_float_t sum,        // three cycles after load
    output logic       not_above   // sum <= 0, with sum
);

  localparam int unsigned EXT_W = FLT_MANT_W + 1;
  localparam int unsigned GUARD_W = 8;
  localparam int unsigned ALIGN_W = EXT_W + GUARD_W;
  localparam int unsigned SUM_W = ALIGN_W + 1;
  localparam int unsigned SHIFT_MAX = ALIGN_W - 1;

  // ORDER
  logic signed [    EXT_W-1:0] a_ext;
  logic signed [    EXT_W-1:0] b_ext;
  logic signed [FLT_EXP_W-1:0] exp_diff;
  logic signed [    EXT_W-1:0] larger;
  logic signed [    EXT_W-1:0] smaller;
  logic        [          5:0] shift;
  logic signed [FLT_EXP_W-1:0] exp_larger     [3];

  assign a_ext    = EXT_W'(a.mant);
  assign b_ext    = subtract ? -EXT_W'(b.mant) : EXT_W'(b.mant);
  assign exp_diff = a.exp - b.exp;

  always_ff @(posedge clk) begin
    if (load) begin
      if (exp_diff >= 0) begin
        larger        <= a_ext;
        smaller      <= b_ext;
        exp_larger[0] <= a.exp;
        shift      <= (exp_diff > $signed(FLT_EXP_W'(SHIFT_MAX))) ? 6'(SHIFT_MAX) : 6'(exp_diff);
      end else begin
        larger        <= b_ext;
        smaller      <= a_ext;
        exp_larger[0] <= b.exp;
        shift      <= (-exp_diff > $signed(FLT_EXP_W'(SHIFT_MAX))) ? 6'(SHIFT_MAX) : 6'(-exp_diff);
      end
    end
  end

  // ALIGN AND ADD
  logic signed [ALIGN_W-1:0] larger_aligned;
  logic signed [ALIGN_W-1:0] smaller_aligned;
  logic signed [  SUM_W-1:0] total;

  assign larger_aligned  = {larger, GUARD_W'(0)};
  assign smaller_aligned = $signed({smaller, GUARD_W'(0)}) >>> shift;

  always_ff @(posedge clk) begin
    total         <= SUM_W'(larger_aligned) + SUM_W'(smaller_aligned);
    exp_larger[1] <= exp_larger[0];
  end

  // COUNT
  // The leading sign bits are counted a cycle ahead of the shift, to keep
  // the count out of the register file's write.
  logic signed [    SUM_W-1:0] total_held;
  logic        [          5:0] run;
  logic                        zero;

  always_ff @(posedge clk) begin
    total_held    <= total;
    run           <= sign_run({total, (64 - SUM_W)'(0)});
    zero          <= (total == '0);
    exp_larger[2] <= exp_larger[1];
  end

  // NORMALIZE
  /* verilator lint_off UNUSEDSIGNAL */
  logic [63:0] shifted;  // only the top half is the mantissa
  /* verilator lint_on UNUSEDSIGNAL */

  assign shifted   = {total_held, (64 - SUM_W)'(0)} << run;
  assign not_above = total_held[SUM_W-1] || zero;

  always_comb begin
    if (zero) begin
      sum = FLT_ZERO;
    end else begin
      sum = '{
          mant: shifted[63-:FLT_MANT_W],
          exp: exp_larger[2] + FLT_EXP_W'(SUM_W - FLT_MANT_W - GUARD_W) - FLT_EXP_W'(run)
      };
    end
  end

endmodule
