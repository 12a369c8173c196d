// Amplitude and attenuation applied to one unit phasor, three cycles of latency.
module lr_tone_scale
  import lr_pkg::*;
#(
    localparam int unsigned SCALED_W = AMP_W + UNIT_W + MAX_ATTEN
) (
    input  logic                       clk,
    input  logic        [   AMP_W-1:0] amp,
    input  logic        [ ATTEN_W-1:0] atten,
    input  logic signed [  UNIT_W-1:0] cosine,
    input  logic signed [  UNIT_W-1:0] sine,
    output logic signed [SCALED_W-1:0] scaled_i,
    output logic signed [SCALED_W-1:0] scaled_q
);

  localparam int unsigned SHIFTED_W = AMP_W + MAX_ATTEN;

  // The attenuation shifts the amplitude ahead of the multiplier, which is
  // exact because the product is kept at full precision.
  logic [  ATTEN_W-1:0] shift;
  logic [SHIFTED_W-1:0] amp_shifted;

  assign shift = ATTEN_W'(MAX_ATTEN) - atten;
  assign amp_shifted = SHIFTED_W'(amp) << shift;

  lr_mul #(
      .A_W     (SHIFTED_W),
      .B_W     (UNIT_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b1),
      .P_W     (SCALED_W)
  ) u_mul_i (
      .clk (clk),
      .load(1'b1),
      .a   (amp_shifted),
      .b   (cosine),
      .p   (scaled_i)
  );

  lr_mul #(
      .A_W     (SHIFTED_W),
      .B_W     (UNIT_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b1),
      .P_W     (SCALED_W)
  ) u_mul_q (
      .clk (clk),
      .load(1'b1),
      .a   (amp_shifted),
      .b   (sine),
      .p   (scaled_q)
  );

endmodule
