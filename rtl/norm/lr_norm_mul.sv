// Pipelined multiplier that registers four partial products and then their sum.
module lr_norm_mul #(
    parameter int unsigned A_W = 24,
    parameter int unsigned B_W = 24,
    parameter bit B_SIGNED = 1'b1,
    parameter int unsigned LO_W = B_W / 2,
    parameter int unsigned SUM_STAGES = 1,  // 2 adds a carry-save stage before the final sum
    localparam int unsigned P_W = A_W + B_W
) (
    input  logic                  clk,
    input  logic signed [A_W-1:0] a,
    input  logic        [B_W-1:0] b,
    output logic signed [P_W-1:0] p
);

  localparam int unsigned HI_W = B_W - LO_W;
  localparam int unsigned A_LO_W = A_W / 2;
  localparam int unsigned A_HI_W = A_W - A_LO_W;
  localparam int unsigned LL_W = A_LO_W + LO_W;
  localparam int unsigned LH_W = A_LO_W + HI_W + 2;
  localparam int unsigned HL_W = A_HI_W + LO_W + 1;
  localparam int unsigned HH_W = A_HI_W + HI_W;  // modulo the width of p

  logic signed [  A_LO_W:0] a_low;
  logic signed [A_HI_W-1:0] a_high;
  logic signed [    LO_W:0] b_low;
  logic signed [    HI_W:0] b_high;
  logic        [  LL_W-1:0] part_ll;
  logic signed [  LH_W-1:0] part_lh;
  logic signed [  HL_W-1:0] part_hl;
  logic signed [  HH_W-1:0] part_hh;

  // OPERAND SPLIT
  // Both operands are halved, so each partial product is about a quarter of
  // the full array and its carry chain half as long.
  assign a_low  = $signed({1'b0, a[A_LO_W-1:0]});
  assign a_high = a[A_W-1:A_LO_W];
  assign b_low  = $signed({1'b0, b[LO_W-1:0]});
  if (B_SIGNED) begin : g_signed_high
    assign b_high = $signed({b[B_W-1], b[B_W-1:LO_W]});
  end else begin : g_unsigned_high
    assign b_high = $signed({1'b0, b[B_W-1:LO_W]});
  end

  // PARTIAL PRODUCTS
  always_ff @(posedge clk) begin
    part_ll <= a[A_LO_W-1:0] * b[LO_W-1:0];
    part_lh <= LH_W'(a_low) * LH_W'(b_high);
    part_hl <= HL_W'(a_high) * HL_W'(b_low);
    part_hh <= HH_W'(a_high) * HH_W'(b_high);
  end

  // SUM
  // The low-low product is unsigned and ends where the high-high product
  // starts, so the two are joined without an adder and the sum has three terms.
  logic signed [P_W-1:0] corners;
  logic signed [P_W-1:0] middle_low;
  logic signed [P_W-1:0] middle_high;

  assign corners     = {part_hh, part_ll};
  assign middle_low  = P_W'(part_lh) <<< LO_W;
  assign middle_high = P_W'(part_hl) <<< A_LO_W;

  if (SUM_STAGES == 1) begin : g_one_stage
    always_ff @(posedge clk) begin
      p <= corners + middle_low + middle_high;
    end
  end else begin : g_two_stages
    // The three terms are first reduced to a sum and a carry word without
    // carry propagation, so the final stage holds one carry chain only.
    logic [P_W-1:0] saved_sum;
    logic [P_W-1:0] saved_carry;

    always_ff @(posedge clk) begin
      saved_sum <= corners ^ middle_low ^ middle_high;
      saved_carry <= ((corners & middle_low) | (corners & middle_high) | (middle_low & middle_high)) << 1;
    end

    always_ff @(posedge clk) begin
      p <= $signed(saved_sum + saved_carry);
    end
  end

endmodule
