// Complex multiply of a point by the conjugate of a reference.
module lr_norm_cmul #(
    parameter  int unsigned A_W = 26,
    parameter  int unsigned B_W = 24,
    localparam int unsigned P_W = A_W + B_W + 1
) (
    input  logic                  clk,
    input  logic signed [A_W-1:0] point_i,
    input  logic signed [A_W-1:0] point_q,
    input  logic signed [B_W-1:0] ref_i,
    input  logic signed [B_W-1:0] ref_q,
    output logic signed [P_W-1:0] out_i,
    output logic signed [P_W-1:0] out_q
);

  logic signed [A_W+B_W-1:0] product_ii;
  logic signed [A_W+B_W-1:0] product_qq;
  logic signed [A_W+B_W-1:0] product_qi;
  logic signed [A_W+B_W-1:0] product_iq;

  // PRODUCTS
  lr_norm_mul #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_ii (
      .clk(clk),
      .a  (point_i),
      .b  (ref_i),
      .p  (product_ii)
  );

  lr_norm_mul #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_qq (
      .clk(clk),
      .a  (point_q),
      .b  (ref_q),
      .p  (product_qq)
  );

  lr_norm_mul #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_qi (
      .clk(clk),
      .a  (point_q),
      .b  (ref_i),
      .p  (product_qi)
  );

  lr_norm_mul #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_iq (
      .clk(clk),
      .a  (point_i),
      .b  (ref_q),
      .p  (product_iq)
  );

  // SUMS
  always_ff @(posedge clk) begin
    out_i <= P_W'(product_ii) + P_W'(product_qq);
    out_q <= P_W'(product_qi) - P_W'(product_iq);
  end

endmodule
