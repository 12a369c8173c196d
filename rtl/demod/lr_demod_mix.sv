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
  localparam int unsigned PRODUCT_W = HALF_W + UNIT_W + 1;

  logic signed [   HALF_W-1:0] i_high;
  logic signed [     HALF_W:0] i_low;
  logic signed [   HALF_W-1:0] q_high;
  logic signed [     HALF_W:0] q_low;
  logic signed [PRODUCT_W-1:0] i_high_cos;
  logic signed [PRODUCT_W-1:0] i_high_sin;
  logic signed [PRODUCT_W-1:0] q_high_cos;
  logic signed [PRODUCT_W-1:0] q_high_sin;
  logic signed [PRODUCT_W-1:0] i_low_cos;
  logic signed [PRODUCT_W-1:0] i_low_sin;
  logic signed [PRODUCT_W-1:0] q_low_cos;
  logic signed [PRODUCT_W-1:0] q_low_sin;

  // Each sample splits into a signed upper byte and an unsigned lower byte.
  assign i_high = x_i[SAMPLE_W-1:HALF_W];
  assign i_low  = {1'b0, x_i[HALF_W-1:0]};
  assign q_high = x_q[SAMPLE_W-1:HALF_W];
  assign q_low  = {1'b0, x_q[HALF_W-1:0]};

  // PARTIAL PRODUCTS
  // The products are registered before any sum, because every sample bit
  // drives the mixers of all slots and leaves little time for an adder.
  always_ff @(posedge clk) begin
    i_high_cos <= i_high * cosine;
    i_high_sin <= i_high * sine;
    q_high_cos <= q_high * cosine;
    q_high_sin <= q_high * sine;
    i_low_cos  <= i_low * cosine;
    i_low_sin  <= i_low * sine;
    q_low_cos  <= q_low * cosine;
    q_low_sin  <= q_low * sine;
  end

  // COMBINE
  // The pair sums are below 32 bits, so only the final add is a wide one.
  logic signed [PRODUCT_W:0] real_high;
  logic signed [PRODUCT_W:0] real_low;
  logic signed [PRODUCT_W:0] imag_high;
  logic signed [PRODUCT_W:0] imag_low;

  assign real_high = (PRODUCT_W + 1)'(i_high_cos) + (PRODUCT_W + 1)'(q_high_sin);
  assign real_low  = (PRODUCT_W + 1)'(i_low_cos) + (PRODUCT_W + 1)'(q_low_sin);
  assign imag_high = (PRODUCT_W + 1)'(q_high_cos) - (PRODUCT_W + 1)'(i_high_sin);
  assign imag_low  = (PRODUCT_W + 1)'(q_low_cos) - (PRODUCT_W + 1)'(i_low_sin);

  always_ff @(posedge clk) begin
    y_i <= (MIX_W'(real_high) <<< HALF_W) + MIX_W'(real_low);
    y_q <= (MIX_W'(imag_high) <<< HALF_W) + MIX_W'(imag_low);
  end

endmodule
