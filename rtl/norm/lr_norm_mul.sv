// Two-stage multiplier that registers two partial products and then their sum.
module lr_norm_mul #(
    parameter  int unsigned A_W      = 24,
    parameter  int unsigned B_W      = 24,
    parameter  bit          B_SIGNED = 1'b1,
    parameter  int unsigned LO_W     = B_W / 2,
    localparam int unsigned P_W      = A_W + B_W
) (
    input  logic                  clk,
    input  logic signed [A_W-1:0] a,
    input  logic        [B_W-1:0] b,
    output logic signed [P_W-1:0] p
);

  localparam int unsigned HI_W = B_W - LO_W;
  localparam int unsigned LO_P_W = A_W + LO_W + 1;
  localparam int unsigned HI_P_W = A_W + HI_W + 1;

  logic signed [    LO_W:0] b_low;
  logic signed [    HI_W:0] b_high;
  logic signed [LO_P_W-1:0] part_low;
  logic signed [HI_P_W-1:0] part_high;

  // OPERAND SPLIT
  assign b_low = $signed({1'b0, b[LO_W-1:0]});
  if (B_SIGNED) begin : g_signed_high
    assign b_high = $signed({b[B_W-1], b[B_W-1:LO_W]});
  end else begin : g_unsigned_high
    assign b_high = $signed({1'b0, b[B_W-1:LO_W]});
  end

  // PARTIAL PRODUCTS
  always_ff @(posedge clk) begin
    part_low  <= LO_P_W'(a) * LO_P_W'(b_low);
    part_high <= HI_P_W'(a) * HI_P_W'(b_high);
  end

  // SUM
  always_ff @(posedge clk) begin
    p <= P_W'(part_low) + (P_W'(part_high) <<< LO_W);
  end

endmodule
