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

  // QUARTER PRODUCTS
  // The demodulator holds the integrals for one cycle only, so they are
  // multiplied at once. Each 50 x 16 product is split into four 25 x 8
  // products: the upper halves are signed, the lower ones unsigned.
  localparam int unsigned LOW_W = ACC_W / 2;
  localparam int unsigned QUARTER_W = LOW_W + HALF_W + 2;

  typedef logic signed [3:0][QUARTER_W-1:0] quarters_t;

  quarters_t i_cos_quarters;
  quarters_t q_sin_quarters;
  quarters_t q_cos_quarters;
  quarters_t i_sin_quarters;

  function automatic quarters_t quarters(logic signed [ACC_W-1:0] value,
                                         logic signed [UNIT_W-1:0] unit);
    logic signed [ LOW_W-1:0] value_high;
    logic signed [   LOW_W:0] value_low;
    logic signed [HALF_W-1:0] unit_high;
    logic signed [  HALF_W:0] unit_low;
    quarters_t                result;
    value_high = value[ACC_W-1:LOW_W];
    value_low  = {1'b0, value[LOW_W-1:0]};
    unit_high  = unit[UNIT_W-1:HALF_W];
    unit_low   = {1'b0, unit[HALF_W-1:0]};
    result[3]  = value_high * unit_high;
    result[2]  = value_high * unit_low;
    result[1]  = value_low * unit_high;
    result[0]  = value_low * unit_low;
    return result;
  endfunction

  always_ff @(posedge clk) begin
    if (load) begin
      i_cos_quarters <= quarters(integral_i, cosine);
      q_sin_quarters <= quarters(integral_q, sine);
      q_cos_quarters <= quarters(integral_q, cosine);
      i_sin_quarters <= quarters(integral_i, sine);
    end
  end

  // PARTIAL PRODUCTS
  // One partial product for each byte of the unit, as the sum of its two
  // quarters.
  logic signed [PARTIAL_W-1:0] i_cos_high;
  logic signed [PARTIAL_W-1:0] i_cos_low;
  logic signed [PARTIAL_W-1:0] q_sin_high;
  logic signed [PARTIAL_W-1:0] q_sin_low;
  logic signed [PARTIAL_W-1:0] q_cos_high;
  logic signed [PARTIAL_W-1:0] q_cos_low;
  logic signed [PARTIAL_W-1:0] i_sin_high;
  logic signed [PARTIAL_W-1:0] i_sin_low;

  function automatic logic signed [PARTIAL_W-1:0] joined(logic signed [QUARTER_W-1:0] high,
                                                         logic signed [QUARTER_W-1:0] low);
    return (PARTIAL_W'(high) <<< LOW_W) + PARTIAL_W'(low);
  endfunction

  always_ff @(posedge clk) begin
    i_cos_high <= joined(i_cos_quarters[3], i_cos_quarters[1]);
    i_cos_low  <= joined(i_cos_quarters[2], i_cos_quarters[0]);
    q_sin_high <= joined(q_sin_quarters[3], q_sin_quarters[1]);
    q_sin_low  <= joined(q_sin_quarters[2], q_sin_quarters[0]);
    q_cos_high <= joined(q_cos_quarters[3], q_cos_quarters[1]);
    q_cos_low  <= joined(q_cos_quarters[2], q_cos_quarters[0]);
    i_sin_high <= joined(i_sin_quarters[3], i_sin_quarters[1]);
    i_sin_low  <= joined(i_sin_quarters[2], i_sin_quarters[0]);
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
