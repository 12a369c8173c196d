// Rotation of one slot's readout integral by minus its discriminator angle, four cycles of latency.
module lr_readout_rotate
  import lr_pkg::*;
#(
    localparam int unsigned OUT_W = 32
) (
    input logic clk,

    input logic signed [UNIT_W-1:0] cosine,      // unit phasor of the captured angle
    input logic signed [UNIT_W-1:0] sine,
    input logic                     load,
    input logic signed [ ACC_W-1:0] integral_i,
    input logic signed [ ACC_W-1:0] integral_q,

    output logic signed [OUT_W-1:0] rotated_re,
    output logic signed [OUT_W-1:0] rotated_im
);

  localparam int unsigned HALF_W = UNIT_W / 2;
  localparam int unsigned PARTIAL_W = ACC_W + HALF_W + 1;
  localparam int unsigned PRODUCT_W = ACC_W + UNIT_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned SCALE = 33;  // unit phasor 2^15 and integral bits 49:18

  // CAPTURE
  // The demodulator holds the integrals for one cycle only.
  logic signed [ACC_W-1:0] held_i;
  logic signed [ACC_W-1:0] held_q;

  always_ff @(posedge clk) begin
    if (load) begin
      held_i <= integral_i;
      held_q <= integral_q;
    end
  end

  // PARTIAL PRODUCTS
  // Each 50 x 16 product is split at the unit's byte boundary: the upper
  // byte is signed, the lower one unsigned.
  logic signed [PARTIAL_W-1:0] i_cos_high;
  logic signed [PARTIAL_W-1:0] i_cos_low;
  logic signed [PARTIAL_W-1:0] q_sin_high;
  logic signed [PARTIAL_W-1:0] q_sin_low;
  logic signed [PARTIAL_W-1:0] q_cos_high;
  logic signed [PARTIAL_W-1:0] q_cos_low;
  logic signed [PARTIAL_W-1:0] i_sin_high;
  logic signed [PARTIAL_W-1:0] i_sin_low;

  always_ff @(posedge clk) begin
    i_cos_high <= held_i * $signed(cosine[UNIT_W-1:HALF_W]);
    i_cos_low  <= held_i * $signed({1'b0, cosine[HALF_W-1:0]});
    q_sin_high <= held_q * $signed(sine[UNIT_W-1:HALF_W]);
    q_sin_low  <= held_q * $signed({1'b0, sine[HALF_W-1:0]});
    q_cos_high <= held_q * $signed(cosine[UNIT_W-1:HALF_W]);
    q_cos_low  <= held_q * $signed({1'b0, cosine[HALF_W-1:0]});
    i_sin_high <= held_i * $signed(sine[UNIT_W-1:HALF_W]);
    i_sin_low  <= held_i * $signed({1'b0, sine[HALF_W-1:0]});
  end

  // PRODUCTS
  logic signed [PRODUCT_W-1:0] i_cos;
  logic signed [PRODUCT_W-1:0] q_sin;
  logic signed [PRODUCT_W-1:0] q_cos;
  logic signed [PRODUCT_W-1:0] i_sin;

  always_ff @(posedge clk) begin
    i_cos <= (PRODUCT_W'(i_cos_high) <<< HALF_W) + PRODUCT_W'(i_cos_low);
    q_sin <= (PRODUCT_W'(q_sin_high) <<< HALF_W) + PRODUCT_W'(q_sin_low);
    q_cos <= (PRODUCT_W'(q_cos_high) <<< HALF_W) + PRODUCT_W'(q_cos_low);
    i_sin <= (PRODUCT_W'(i_sin_high) <<< HALF_W) + PRODUCT_W'(i_sin_low);
  end

  // ROTATED INTEGRAL
  // The low bits are dropped by the scaling, and the top bits only repeat the
  // sign because an integral stays below 2^48 in magnitude.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sum_re = SUM_W'(i_cos) + SUM_W'(q_sin);
  assign sum_im = SUM_W'(q_cos) - SUM_W'(i_sin);

  always_ff @(posedge clk) begin
    rotated_re <= sum_re[SCALE+:OUT_W];
    rotated_im <= sum_im[SCALE+:OUT_W];
  end

endmodule
