// Chooses the division denominator, the larger of the reference's squared magnitude and the clamp threshold squared.
module lr_norm_divisor #(
    parameter int unsigned MANT_W = 24,
    parameter int unsigned EXP_W  = 10
) (
    input logic clk,
    input logic divide,
    input logic [MANT_W-1:0] clamp_mant,
    input logic signed [7:0] clamp_exp,
    input logic signed [MANT_W-1:0] ref_i,  // aligned reference
    input logic signed [MANT_W-1:0] ref_q,
    input logic signed [EXP_W-1:0] ref_exp,
    output logic [MANT_W-1:0] denom_mant,
    output logic signed [ EXP_W-1:0] denom_exp,   // denominator = denom_mant / 2^(MANT_W-1) * 2^denom_exp
    output logic clamp
);

  localparam int unsigned SQUARE_W = 2 * MANT_W;
  localparam int unsigned SHIFT_W = $clog2(MANT_W);
  localparam int unsigned TOP = SQUARE_W - 1;

  // THRESHOLD
  // The threshold follows the job's configuration, which is static while a
  // job runs, so its square is settled long before the first point.
  logic        [ SHIFT_W-1:0] threshold_shift;
  logic        [  MANT_W-1:0] threshold_norm;  // the next value of the multiplier's operands
  logic signed [   EXP_W-1:0] threshold_norm_exp;
  logic                       threshold_zero;
  logic signed [  SQUARE_W:0] threshold_square;
  logic signed [   EXP_W-1:0] threshold_square_exp;
  logic        [SQUARE_W-1:0] threshold_aligned;
  logic signed [   EXP_W-1:0] threshold_exp;
  logic                       threshold_zero_held;
  logic                       threshold_zero_late;

  always_comb begin
    threshold_shift = '0;
    for (int bit_index = 0; bit_index < MANT_W; bit_index++) begin
      if (clamp_mant[bit_index]) begin
        threshold_shift = SHIFT_W'(MANT_W - 1 - bit_index);
      end
    end
  end

  assign threshold_norm = clamp_mant << threshold_shift;

  always_ff @(posedge clk) begin
    threshold_norm_exp <= EXP_W'(clamp_exp) - EXP_W'(threshold_shift);
    threshold_zero     <= (clamp_mant == '0);
  end

  lr_mul #(
      .A_W     (MANT_W),
      .B_W     (MANT_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0),
      .P_W     (SQUARE_W + 1)
  ) u_threshold_square (
      .clk (clk),
      .load(1'b1),
      .a   (threshold_norm),
      .b   (threshold_norm),
      .p   (threshold_square)
  );

  lr_norm_delay #(
      .WIDTH (EXP_W + 1),
      .STAGES(2)
  ) u_threshold_delay (
      .clk(clk),
      .in ({threshold_zero, threshold_norm_exp}),
      .out({threshold_zero_held, threshold_square_exp})
  );

  always_ff @(posedge clk) begin
    if (threshold_square[TOP]) begin
      threshold_aligned <= threshold_square[TOP:0];
      threshold_exp     <= (threshold_square_exp <<< 1) + EXP_W'(TOP);
    end else begin
      threshold_aligned <= {threshold_square[TOP-1:0], 1'b0};
      threshold_exp     <= (threshold_square_exp <<< 1) + EXP_W'(TOP - 1);
    end
    threshold_zero_late <= threshold_zero_held;
  end

  // REFERENCE SQUARED MAGNITUDE
  // The two squares are added in the stage that aligns their sum, as the
  // only adder after the product registers.
  /* verilator lint_off UNUSEDSIGNAL */
  // The sign bits of the squares are zero.
  logic signed [  SQUARE_W-1:0] square_i;
  logic signed [  SQUARE_W-1:0] square_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [SQUARE_W-1:0] ref_square;
  logic signed [   EXP_W-1:0] ref_exp_held;
  logic        [SQUARE_W-1:0] ref_aligned;
  logic signed [   EXP_W-1:0] ref_square_exp;
  logic                       ref_zero;
  logic                       divide_late;

  lr_mul #(
      .A_W(MANT_W),
      .B_W(MANT_W)
  ) u_square_i (
      .clk (clk),
      .load(1'b1),
      .a   (ref_i),
      .b   (ref_i),
      .p   (square_i)
  );

  lr_mul #(
      .A_W(MANT_W),
      .B_W(MANT_W)
  ) u_square_q (
      .clk (clk),
      .load(1'b1),
      .a   (ref_q),
      .b   (ref_q),
      .p   (square_q)
  );

  assign ref_square = $unsigned(square_i) + $unsigned(square_q);

  lr_norm_delay #(
      .WIDTH (EXP_W),
      .STAGES(3)
  ) u_ref_exp_delay (
      .clk(clk),
      .in (ref_exp),
      .out(ref_exp_held)
  );

  // The aligned reference squared lies in [2^(TOP-3), 2^TOP], so three
  // leading positions are possible, plus zero.
  always_ff @(posedge clk) begin
    ref_zero <= (ref_square == '0);
    if (ref_square[TOP]) begin
      ref_aligned    <= ref_square;
      ref_square_exp <= (ref_exp_held <<< 1) + EXP_W'(TOP);
    end else if (ref_square[TOP-1]) begin
      ref_aligned    <= ref_square << 1;
      ref_square_exp <= (ref_exp_held <<< 1) + EXP_W'(TOP - 1);
    end else if (ref_square[TOP-2]) begin
      ref_aligned    <= ref_square << 2;
      ref_square_exp <= (ref_exp_held <<< 1) + EXP_W'(TOP - 2);
    end else begin
      ref_aligned    <= ref_square << 3;
      ref_square_exp <= (ref_exp_held <<< 1) + EXP_W'(TOP - 3);
    end
  end

  lr_norm_delay #(
      .WIDTH (1),
      .STAGES(4)
  ) u_divide_delay (
      .clk(clk),
      .in (divide),
      .out(divide_late)
  );

  // COMPARE AND SELECT
  logic below;
  logic use_threshold;

  assign below = ref_zero
               || (ref_square_exp < threshold_exp)
               || ((ref_square_exp == threshold_exp) && (ref_aligned < threshold_aligned));
  assign use_threshold = divide_late && !threshold_zero_late && below;

  always_ff @(posedge clk) begin
    clamp <= use_threshold;
    if (use_threshold) begin
      denom_mant <= threshold_aligned[TOP-:MANT_W];
      denom_exp  <= threshold_exp;
    end else begin
      denom_mant <= ref_aligned[TOP-:MANT_W];
      denom_exp  <= ref_square_exp;
    end
  end

endmodule
