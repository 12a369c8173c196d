// Block floating-point renormalization that truncates toward zero to a 24-bit mantissa pair.
module lr_norm_bfp #(
    parameter  int unsigned IN_W   = 30,
    parameter  int unsigned EXP_W  = 12,
    localparam int unsigned MANT_W = lr_pkg::MANT_W,
    localparam int unsigned MAG_W  = MANT_W - 1
) (
    input  logic                            clk,
    input  logic signed [         IN_W-1:0] in_i,
    input  logic signed [         IN_W-1:0] in_q,
    input  logic signed [        EXP_W-1:0] in_exp,
    output logic        [        MAG_W-1:0] mag_i,     // magnitudes, one cycle before the word
    output logic        [        MAG_W-1:0] mag_q,
    output logic signed [        EXP_W-1:0] full_exp,  // exponent of the magnitudes, unclipped
    output logic                            zero,
    output logic signed [       MANT_W-1:0] out_i,
    output logic signed [       MANT_W-1:0] out_q,
    output logic signed [lr_pkg::EXP_W-1:0] out_exp
);

  localparam int unsigned SHIFT_W = $clog2(IN_W);
  localparam logic signed [EXP_W-1:0] EXP_MAX = EXP_W'(2 ** (lr_pkg::EXP_W - 1) - 1);
  localparam logic signed [EXP_W-1:0] EXP_MIN = -EXP_W'(2 ** (lr_pkg::EXP_W - 1));

  // MAGNITUDES
  logic        [ IN_W-1:0] abs_i;
  logic        [ IN_W-1:0] abs_q;
  logic                    sign_i;
  logic                    sign_q;
  logic signed [EXP_W-1:0] base_exp;

  always_ff @(posedge clk) begin
    abs_i    <= in_i[IN_W-1] ? -in_i : in_i;
    abs_q    <= in_q[IN_W-1] ? -in_q : in_q;
    sign_i   <= in_i[IN_W-1];
    sign_q   <= in_q[IN_W-1];
    base_exp <= in_exp;
  end

  // LEADING ONE AND SHIFT
  logic [   IN_W-1:0] either;
  logic [SHIFT_W-1:0] shift;
  logic               sign_i_late;
  logic               sign_q_late;

  assign either = abs_i | abs_q;

  always_comb begin
    shift = '0;
    for (int bit_index = MAG_W; bit_index < IN_W; bit_index++) begin
      if (either[bit_index]) begin
        shift = SHIFT_W'(bit_index - MAG_W + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    mag_i       <= MAG_W'(abs_i >> shift);
    mag_q       <= MAG_W'(abs_q >> shift);
    full_exp    <= base_exp + EXP_W'(shift);
    zero        <= (either == '0);
    sign_i_late <= sign_i;
    sign_q_late <= sign_q;
  end

  // SIGN AND EXPONENT RANGE
  always_ff @(posedge clk) begin
    out_i <= sign_i_late ? -MANT_W'(mag_i) : MANT_W'(mag_i);
    out_q <= sign_q_late ? -MANT_W'(mag_q) : MANT_W'(mag_q);
    if (zero) begin
      out_exp <= '0;
    end else if (full_exp > EXP_MAX) begin
      out_exp <= lr_pkg::EXP_W'(EXP_MAX);
    end else if (full_exp < EXP_MIN) begin
      out_exp <= lr_pkg::EXP_W'(EXP_MIN);
    end else begin
      out_exp <= lr_pkg::EXP_W'(full_exp);
    end
  end

endmodule
