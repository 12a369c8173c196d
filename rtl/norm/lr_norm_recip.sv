// Reciprocal of a mantissa in [1, 2) from a seed table and one Newton-Raphson step.
module lr_norm_recip (
    input  logic        clk,
    input  logic [23:0] in_mant,    // value in_mant / 2^23
    output logic [19:0] recip_mant  // value recip_mant / 2^19, in (1/2, 1]
);

  localparam int unsigned INDEX_W = 7;
  localparam int unsigned SEED_W = 10;
  localparam int unsigned SEEDS = 2 ** INDEX_W;

  // Seed i is 1/x at the middle of its interval, times 2^SEED_W and rounded.
  // Elaboration-time integer arithmetic only.
  function automatic logic [SEED_W-1:0] seed_value(int unsigned index);
    int unsigned numerator;
    int unsigned denominator;
    numerator   = 2 ** (SEED_W + INDEX_W + 1);
    denominator = 2 ** (INDEX_W + 1) + 2 * index + 1;
    return SEED_W'((2 * numerator + denominator) / (2 * denominator));
  endfunction

  logic [SEEDS-1:0][SEED_W-1:0] seed_table;

  for (genvar index = 0; index < SEEDS; index++) begin : g_seed
    assign seed_table[index] = seed_value(index);
  end

  // SEED
  // The table output goes straight into the operand register of the error
  // multiplier, and into a register of its own for the refinement.
  logic [SEED_W-1:0] seed_next;
  logic [SEED_W-1:0] seed;

  assign seed_next = seed_table[in_mant[22-:INDEX_W]];

  always_ff @(posedge clk) begin
    seed <= seed_next;
  end

  // ERROR TERM
  // product = x * y0 * 2^33, and 2 - x * y0 is kept with 20 fraction bits.
  logic signed [      34:0] product;
  logic        [      21:0] correction;
  logic        [      34:0] difference;
  logic        [SEED_W-1:0] seed_late;

  lr_mul #(
      .A_W     (24),
      .B_W     (SEED_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0),
      .P_W     (35)
  ) u_error (
      .clk (clk),
      .load(1'b1),
      .a   (in_mant),
      .b   (seed_next),
      .p   (product)
  );

  // The refinement's operand registers take the place of a last delay stage
  // and of a correction register.
  lr_norm_delay #(
      .WIDTH (SEED_W),
      .STAGES(2)
  ) u_seed_delay (
      .clk(clk),
      .in (seed),
      .out(seed_late)
  );

  assign difference = 35'(1) << 34;
  assign correction = 22'((difference - $unsigned(product)) >> 13);

  // REFINEMENT
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the 20 bits of the reciprocal are taken from the product.
  logic signed [32:0] refined;
  /* verilator lint_on UNUSEDSIGNAL */

  lr_mul #(
      .A_W     (22),
      .B_W     (SEED_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0),
      .P_W     (33)
  ) u_refine (
      .clk (clk),
      .load(1'b1),
      .a   (correction),
      .b   (seed_late),
      .p   (refined)
  );

  assign recip_mant = refined[30:11];

endmodule
