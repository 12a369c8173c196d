// One ADC sample times the conjugate of one unit phasor, as four registered products.
module lr_demod_mix
  import lr_pkg::*;
#(
    localparam int unsigned PRODUCT_W = SAMPLE_W + UNIT_W
) (
    input  logic                        clk,
    input  logic signed [ SAMPLE_W-1:0] x_i,     // operands of the next cycle
    input  logic signed [ SAMPLE_W-1:0] x_q,
    input  logic signed [   UNIT_W-1:0] cosine,
    input  logic signed [   UNIT_W-1:0] sine,
    output logic signed [PRODUCT_W-1:0] i_cos,   // three cycles after the operands
    output logic signed [PRODUCT_W-1:0] q_sin,
    output logic signed [PRODUCT_W-1:0] q_cos,
    output logic signed [PRODUCT_W-1:0] i_sin
);

  lr_mul #(
      .A_W(SAMPLE_W),
      .B_W(UNIT_W)
  ) u_i_cos (
      .clk (clk),
      .load(1'b1),
      .a   (x_i),
      .b   (cosine),
      .p   (i_cos)
  );

  lr_mul #(
      .A_W(SAMPLE_W),
      .B_W(UNIT_W)
  ) u_q_sin (
      .clk (clk),
      .load(1'b1),
      .a   (x_q),
      .b   (sine),
      .p   (q_sin)
  );

  lr_mul #(
      .A_W(SAMPLE_W),
      .B_W(UNIT_W)
  ) u_q_cos (
      .clk (clk),
      .load(1'b1),
      .a   (x_q),
      .b   (cosine),
      .p   (q_cos)
  );

  lr_mul #(
      .A_W(SAMPLE_W),
      .B_W(UNIT_W)
  ) u_i_sin (
      .clk (clk),
      .load(1'b1),
      .a   (x_i),
      .b   (sine),
      .p   (i_sin)
  );

endmodule
