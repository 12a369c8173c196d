// Amplitude and attenuation applied to one unit phasor, two cycles of latency.
module lr_tone_scale
  import lr_pkg::*;
#(
    localparam int unsigned SCALED_W = AMP_W + UNIT_W + MAX_ATTEN
) (
    input  logic                       clk,
    input  logic        [   AMP_W-1:0] amp_cosine,  // two copies of the amplitude
    input  logic        [   AMP_W-1:0] amp_sine,
    input  logic        [ ATTEN_W-1:0] atten,
    input  logic signed [  UNIT_W-1:0] cosine,
    input  logic signed [  UNIT_W-1:0] sine,
    output logic signed [SCALED_W-1:0] scaled_i,
    output logic signed [SCALED_W-1:0] scaled_q
);

  localparam int unsigned HALF_W = AMP_W / 2;
  localparam int unsigned PARTIAL_W = HALF_W + UNIT_W + 1;
  localparam int unsigned PRODUCT_W = AMP_W + UNIT_W;

  logic signed [PARTIAL_W-1:0] cosine_low;
  logic signed [PARTIAL_W-1:0] cosine_high;
  logic signed [PARTIAL_W-1:0] sine_low;
  logic signed [PARTIAL_W-1:0] sine_high;
  logic        [  ATTEN_W-1:0] atten_held;
  logic signed [PRODUCT_W-1:0] product_i;
  logic signed [PRODUCT_W-1:0] product_q;
  logic        [  ATTEN_W-1:0] shift;

  // PARTIAL PRODUCTS
  always_ff @(posedge clk) begin
    cosine_low  <= $signed({1'b0, amp_cosine[HALF_W-1:0]}) * cosine;
    cosine_high <= $signed({1'b0, amp_cosine[AMP_W-1:HALF_W]}) * cosine;
    sine_low    <= $signed({1'b0, amp_sine[HALF_W-1:0]}) * sine;
    sine_high   <= $signed({1'b0, amp_sine[AMP_W-1:HALF_W]}) * sine;
    atten_held  <= atten;
  end

  // COMBINE AND SHIFT
  assign product_i = (PRODUCT_W'(cosine_high) <<< HALF_W) + PRODUCT_W'(cosine_low);
  assign product_q = (PRODUCT_W'(sine_high) <<< HALF_W) + PRODUCT_W'(sine_low);
  assign shift = ATTEN_W'(MAX_ATTEN) - atten_held;

  always_ff @(posedge clk) begin
    scaled_i <= SCALED_W'(product_i) <<< shift;
    scaled_q <= SCALED_W'(product_q) <<< shift;
  end

endmodule
