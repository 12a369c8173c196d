// Complex multiply of a point by the conjugate of a reference, four cycles after the operands.
module lr_norm_cmul #(
    parameter  int unsigned A_W = 26,
    parameter  int unsigned B_W = 24,
    localparam int unsigned P_W = A_W + B_W + 1
) (
    input  logic                  clk,
    input  logic signed [A_W-1:0] point_i,  // operands of the next cycle
    input  logic signed [A_W-1:0] point_q,
    input  logic signed [B_W-1:0] ref_i,
    input  logic signed [B_W-1:0] ref_q,
    output logic signed [P_W-1:0] out_i,
    output logic signed [P_W-1:0] out_q
);

  localparam int unsigned PRODUCT_W = A_W + B_W;
  localparam int unsigned PRODUCTS = 4;

  // PRODUCTS
  // In the order point_i ref_i, point_q ref_q, point_q ref_i, point_i ref_q
  logic signed [A_W-1:0] factor_a[PRODUCTS];
  logic signed [B_W-1:0] factor_b[PRODUCTS];
  logic signed [PRODUCT_W-1:0] product[PRODUCTS];

  assign factor_a[0] = point_i;
  assign factor_b[0] = ref_i;
  assign factor_a[1] = point_q;
  assign factor_b[1] = ref_q;
  assign factor_a[2] = point_q;
  assign factor_b[2] = ref_i;
  assign factor_a[3] = point_i;
  assign factor_b[3] = ref_q;

  for (genvar index = 0; index < PRODUCTS; index++) begin : g_product
    lr_mul #(
        .A_W(A_W),
        .B_W(B_W)
    ) u_mul (
        .clk (clk),
        .load(1'b1),
        .a   (factor_a[index]),
        .b   (factor_b[index]),
        .p   (product[index])
    );
  end

  // SUMS
  always_ff @(posedge clk) begin
    out_i <= P_W'(product[0]) + P_W'(product[1]);
    out_q <= P_W'(product[2]) - P_W'(product[3]);
  end

endmodule
