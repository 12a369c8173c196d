// Pipelined multiplier with operand registers of its own, three cycles of latency.
module lr_mul #(
    parameter  int unsigned A_W      = 16,
    parameter  int unsigned B_W      = 16,
    parameter  bit          A_SIGNED = 1'b1,
    parameter  bit          B_SIGNED = 1'b1,
    parameter  int unsigned P_W      = A_W + B_W,  // modulo 2^P_W
    parameter  int unsigned BIAS     = 0,          // added to the product, for rounding
    parameter  int unsigned PART_MAX = 12,         // widest operand part of a partial product
    localparam int unsigned A_PARTS  = (A_W + PART_MAX) / PART_MAX,
    localparam int unsigned B_PARTS  = (B_W + PART_MAX) / PART_MAX
) (
    input  logic                  clk,
    input  logic                  load,  // takes a and b into the operand registers
    input  logic        [A_W-1:0] a,
    input  logic        [B_W-1:0] b,
    output logic signed [P_W-1:0] p
);

  // Each operand with its sign or zero bit is cut into equal parts. The top
  // part is signed and the others unsigned, and every part gets one more bit
  // so that all partial products are signed.
  localparam int unsigned A_PART_W = (A_W + A_PARTS) / A_PARTS;
  localparam int unsigned B_PART_W = (B_W + B_PARTS) / B_PARTS;
  localparam int unsigned A_EXT_W = A_PARTS * A_PART_W;
  localparam int unsigned B_EXT_W = B_PARTS * B_PART_W;
  localparam int unsigned PART_W = A_PART_W + B_PART_W + 2;

  // OPERAND REGISTERS
  // Every multiplier has its own operand registers, so no register outside
  // drives more than one array. Synthesis keeps the copies apart.
  logic [A_W-1:0] a_held;
  logic [B_W-1:0] b_held;

  (* keep = "true" *)
  always_ff @(posedge clk) begin
    if (load) begin
      a_held <= a;
      b_held <= b;
    end
  end

  // OPERAND PARTS
  logic        [A_EXT_W-1:0] a_ext;
  logic        [B_EXT_W-1:0] b_ext;
  logic signed [ A_PART_W:0] a_part[A_PARTS];
  logic signed [ B_PART_W:0] b_part[B_PARTS];

  if (A_SIGNED) begin : g_a_signed
    assign a_ext = {{(A_EXT_W - A_W) {a_held[A_W-1]}}, a_held};
  end else begin : g_a_unsigned
    assign a_ext = {{(A_EXT_W - A_W) {1'b0}}, a_held};
  end

  if (B_SIGNED) begin : g_b_signed
    assign b_ext = {{(B_EXT_W - B_W) {b_held[B_W-1]}}, b_held};
  end else begin : g_b_unsigned
    assign b_ext = {{(B_EXT_W - B_W) {1'b0}}, b_held};
  end

  always_comb begin
    for (int i = 0; i < A_PARTS; i++) begin
      a_part[i] = $signed({1'b0, a_ext[i*A_PART_W+:A_PART_W]});
    end
    a_part[A_PARTS-1] = $signed({a_ext[A_EXT_W-1], a_ext[A_EXT_W-1-:A_PART_W]});
    for (int j = 0; j < B_PARTS; j++) begin
      b_part[j] = $signed({1'b0, b_ext[j*B_PART_W+:B_PART_W]});
    end
    b_part[B_PARTS-1] = $signed({b_ext[B_EXT_W-1], b_ext[B_EXT_W-1-:B_PART_W]});
  end

  // PARTIAL PRODUCTS
  logic signed [PART_W-1:0] part[A_PARTS][B_PARTS];

  always_ff @(posedge clk) begin
    for (int i = 0; i < A_PARTS; i++) begin
      for (int j = 0; j < B_PARTS; j++) begin
        part[i][j] <= PART_W'(a_part[i]) * PART_W'(b_part[j]);
      end
    end
  end

  // SUM
  // One adder tree with a single carry chain takes all partial products and
  // the constant bias. Parts that start above the product width drop out.
  logic signed [P_W-1:0] total;

  always_comb begin
    total = P_W'(BIAS);
    for (int i = 0; i < A_PARTS; i++) begin
      for (int j = 0; j < B_PARTS; j++) begin
        if (i * A_PART_W + j * B_PART_W < P_W) begin
          total = total + (P_W'(part[i][j]) <<< (i * A_PART_W + j * B_PART_W));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    p <= total;
  end

endmodule
