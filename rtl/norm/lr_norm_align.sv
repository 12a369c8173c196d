// Left-justifies a complex block floating-point value so that a mantissa reaches bit MANT_W-2.
module lr_norm_align #(
    parameter  int unsigned MANT_W    = 24,
    parameter  int unsigned EXP_IN_W  = 8,
    parameter  int unsigned EXP_OUT_W = 10,
    localparam int unsigned SHIFT_W   = $clog2(MANT_W)
) (
    input  logic                        clk,
    input  logic signed [   MANT_W-1:0] in_i,
    input  logic signed [   MANT_W-1:0] in_q,
    input  logic signed [ EXP_IN_W-1:0] in_exp,
    output logic signed [   MANT_W-1:0] out_i,
    output logic signed [   MANT_W-1:0] out_q,
    output logic signed [EXP_OUT_W-1:0] out_exp
);

  logic        [   MANT_W-2:0] differs;
  logic        [  SHIFT_W-1:0] shift;
  logic signed [   MANT_W-1:0] held_i;
  logic signed [   MANT_W-1:0] held_q;
  logic signed [EXP_OUT_W-1:0] held_exp;
  logic        [  SHIFT_W-1:0] held_shift;

  // LEADING SIGN COUNT
  // Bits that differ from the sign bit, merged over I and Q. Counting on the
  // two's complement form lets -2^(MANT_W-1) through, so the aligned
  // magnitude range is [2^(MANT_W-2), 2^(MANT_W-1)] inclusive.
  assign differs = (in_i[MANT_W-2:0] ^ {(MANT_W - 1) {in_i[MANT_W-1]}})
                 | (in_q[MANT_W-2:0] ^ {(MANT_W - 1) {in_q[MANT_W-1]}});

  always_comb begin
    shift = SHIFT_W'(MANT_W - 1);
    for (int bit_index = 0; bit_index < MANT_W - 1; bit_index++) begin
      if (differs[bit_index]) begin
        shift = SHIFT_W'(MANT_W - 2 - bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    held_i     <= in_i;
    held_q     <= in_q;
    held_exp   <= EXP_OUT_W'(in_exp);
    held_shift <= shift;
  end

  // SHIFT
  always_ff @(posedge clk) begin
    out_i   <= held_i <<< held_shift;
    out_q   <= held_q <<< held_shift;
    out_exp <= held_exp - EXP_OUT_W'(held_shift);
  end

endmodule
