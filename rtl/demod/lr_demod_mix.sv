// One ADC sample times the conjugate of one unit phasor, two cycles of latency.
module lr_demod_mix
  import lr_pkg::*;
#(
    localparam int unsigned MIX_W = SAMPLE_W + UNIT_W + 1
) (
    input  logic                       clk,
    input  logic signed [SAMPLE_W-1:0] x_i,
    input  logic signed [SAMPLE_W-1:0] x_q,
    input  logic signed [  UNIT_W-1:0] cosine,
    input  logic signed [  UNIT_W-1:0] sine,
    output logic signed [   MIX_W-1:0] y_i,
    output logic signed [   MIX_W-1:0] y_q
);

  localparam int unsigned HALF_W = SAMPLE_W / 2;
  localparam int unsigned PARTIAL_W = HALF_W + UNIT_W + 2;

  logic signed [   HALF_W-1:0] i_high;
  logic signed [     HALF_W:0] i_low;
  logic signed [   HALF_W-1:0] q_high;
  logic signed [     HALF_W:0] q_low;
  logic signed [PARTIAL_W-1:0] real_high;
  logic signed [PARTIAL_W-1:0] real_low;
  logic signed [PARTIAL_W-1:0] imag_high;
  logic signed [PARTIAL_W-1:0] imag_low;

  // Each sample splits into a signed upper byte and an unsigned lower byte.
  assign i_high = x_i[SAMPLE_W-1:HALF_W];
  assign i_low  = {1'b0, x_i[HALF_W-1:0]};
  assign q_high = x_q[SAMPLE_W-1:HALF_W];
  assign q_low  = {1'b0, x_q[HALF_W-1:0]};

  // PARTIAL PRODUCTS
  always_ff @(posedge clk) begin
    real_high <= i_high * cosine + q_high * sine;
    real_low  <= i_low * cosine + q_low * sine;
    imag_high <= q_high * cosine - i_high * sine;
    imag_low  <= q_low * cosine - i_low * sine;
  end

  // COMBINE
  always_ff @(posedge clk) begin
    y_i <= (MIX_W'(real_high) <<< HALF_W) + MIX_W'(real_low);
    y_q <= (MIX_W'(imag_high) <<< HALF_W) + MIX_W'(imag_low);
  end

endmodule
