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

  localparam int unsigned PRODUCT_W = ACC_W + UNIT_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned SCALE = 33;  // unit phasor 2^15 and integral bits 49:18

  // PRODUCTS
  // The demodulator holds the integrals for one cycle only, so the operand
  // registers of the multipliers take them with the load.
  logic signed [PRODUCT_W-1:0] i_cos;
  logic signed [PRODUCT_W-1:0] q_sin;
  logic signed [PRODUCT_W-1:0] q_cos;
  logic signed [PRODUCT_W-1:0] i_sin;

  lr_mul #(
      .A_W(ACC_W),
      .B_W(UNIT_W)
  ) u_i_cos (
      .clk (clk),
      .load(load),
      .a   (integral_i),
      .b   (cosine),
      .p   (i_cos)
  );

  lr_mul #(
      .A_W(ACC_W),
      .B_W(UNIT_W)
  ) u_q_sin (
      .clk (clk),
      .load(load),
      .a   (integral_q),
      .b   (sine),
      .p   (q_sin)
  );

  lr_mul #(
      .A_W(ACC_W),
      .B_W(UNIT_W)
  ) u_q_cos (
      .clk (clk),
      .load(load),
      .a   (integral_q),
      .b   (cosine),
      .p   (q_cos)
  );

  lr_mul #(
      .A_W(ACC_W),
      .B_W(UNIT_W)
  ) u_i_sin (
      .clk (clk),
      .load(load),
      .a   (integral_i),
      .b   (sine),
      .p   (i_sin)
  );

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
