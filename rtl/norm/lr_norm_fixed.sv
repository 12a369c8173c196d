// Converts the CORDIC magnitude to a saturated, rounded 32-bit fixed-point value.
module lr_norm_fixed #(
    parameter int unsigned IN_W  = 28,
    parameter int unsigned EXP_W = 12
) (
    input  logic                            clk,
    input  logic        [         IN_W-1:0] in_mag,     // mantissa magnitude * CORDIC gain * 2^3
    input  logic signed [        EXP_W-1:0] in_exp,
    input  logic                            in_zero,
    input  logic signed [lr_pkg::EXP_W-1:0] mag_shift,
    output logic        [lr_pkg::MAG_W-1:0] mag
);

  localparam int unsigned GAIN_W = 23;
  localparam int unsigned PRODUCT_W = IN_W + 1 + GAIN_W;
  localparam int unsigned DROP = 16;
  localparam int unsigned KEEP_W = PRODUCT_W - 1 - DROP;
  localparam int unsigned TERM_W = KEEP_W + 1;
  localparam int unsigned SHIFT_W = EXP_W + 2;
  localparam int unsigned MAG_W = lr_pkg::MAG_W;
  localparam logic [GAIN_W-1:0] INV_GAIN = 23'd5094007;  // 2^23 / CORDIC gain of 12 iterations
  // The kept product is the mantissa magnitude times 2^10, so the output
  // scale 2^(exp + 24 - mag_shift) becomes a shift by exp - mag_shift + 14.
  localparam int SCALE_OFFSET = 14;

  // GAIN CORRECTION
  /* verilator lint_off UNUSEDSIGNAL */
  // The sign bit and the bits below the rounding point are not needed.
  logic signed [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [    EXP_W-1:0] exp_held;
  logic                        zero_held;

  lr_mul #(
      .A_W     (IN_W),
      .B_W     (GAIN_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0),
      .P_W     (PRODUCT_W)
  ) u_gain (
      .clk (clk),
      .load(1'b1),
      .a   (in_mag),
      .b   (INV_GAIN),
      .p   (product)
  );

  lr_norm_delay #(
      .WIDTH (EXP_W + 1),
      .STAGES(3)
  ) u_exp_delay (
      .clk(clk),
      .in ({in_zero, in_exp}),
      .out({zero_held, exp_held})
  );

  // SHIFT
  // The term carries one bit below the result for the rounding step.
  logic        [ KEEP_W-1:0] kept;
  logic signed [SHIFT_W-1:0] shift;
  logic        [SHIFT_W-1:0] right;
  logic        [ TERM_W-1:0] term;
  logic                      saturate;

  assign kept  = product[PRODUCT_W-2-:KEEP_W];
  assign shift = SHIFT_W'(exp_held) - SHIFT_W'(mag_shift) + SHIFT_W'(SCALE_OFFSET);
  assign right = -shift - SHIFT_W'(1);

  always_ff @(posedge clk) begin
    saturate <= 1'b0;
    if (zero_held) begin
      term <= '0;
    end else if (shift > 0) begin
      term     <= '0;
      saturate <= 1'b1;
    end else if (shift == 0) begin
      term <= {kept, 1'b0};
    end else if (right >= SHIFT_W'(TERM_W)) begin
      term <= '0;
    end else begin
      term <= TERM_W'(kept) >> right;
    end
  end

  // ROUND AND SATURATE
  // The half-up rounding adds the term's low bit to the 32 bits above it in
  // two cycles, the lower half first with its carry registered, because one
  // 32-bit increment after the shifter does not fit the clock. The term bits
  // above those only flag an overflow.
  localparam int unsigned HALF_W = MAG_W / 2;

  logic [HALF_W-1:0] low_rounded;
  logic [HALF_W-1:0] high_held;
  logic              middle_carry;
  logic              out_of_range;
  logic [  HALF_W:0] high_rounded;

  always_ff @(posedge clk) begin
    {middle_carry, low_rounded} <= (HALF_W + 1)'(term[HALF_W:1]) + (HALF_W + 1)'(term[0]);
    high_held                   <= term[MAG_W:HALF_W+1];
    out_of_range                <= saturate || (term[TERM_W-1:MAG_W+1] != '0);
  end

  assign high_rounded = (HALF_W + 1)'(high_held) + (HALF_W + 1)'(middle_carry);

  always_ff @(posedge clk) begin
    if (out_of_range || high_rounded[HALF_W]) begin
      mag <= '1;
    end else begin
      mag <= {high_rounded[HALF_W-1:0], low_rounded};
    end
  end

endmodule
