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

  localparam int unsigned A_LO_W = A_W / 2;
  localparam int unsigned A_HI_W = A_W - A_LO_W;
  localparam int unsigned B_LO_W = B_W / 2;
  localparam int unsigned B_HI_W = B_W - B_LO_W;
  localparam int unsigned LL_W = A_LO_W + B_LO_W;
  localparam int unsigned LH_W = A_LO_W + B_HI_W + 1;
  localparam int unsigned HL_W = A_HI_W + B_LO_W + 1;
  localparam int unsigned HH_W = P_W - LL_W;  // modulo the width of the result
  localparam int unsigned PRODUCTS = 4;
  localparam int unsigned TERMS = 7;

  typedef logic [P_W-1:0] term_t;
  typedef term_t [TERMS-1:0] terms_t;

  // Products in the order point_i ref_i, point_q ref_q, point_q ref_i, point_i ref_q
  logic signed [A_W-1:0] factor_a[PRODUCTS];
  logic signed [B_W-1:0] factor_b[PRODUCTS];

  assign factor_a[0] = point_i;
  assign factor_b[0] = ref_i;
  assign factor_a[1] = point_q;
  assign factor_b[1] = ref_q;
  assign factor_a[2] = point_q;
  assign factor_b[2] = ref_i;
  assign factor_a[3] = point_i;
  assign factor_b[3] = ref_q;

  // PARTIAL PRODUCTS
  // Both factors are halved. The unsigned low-low product ends where the
  // high-high product starts, so those two are joined without an adder.
  logic        [LL_W-1:0] part_ll[PRODUCTS];
  logic signed [LH_W-1:0] part_lh[PRODUCTS];
  logic signed [HL_W-1:0] part_hl[PRODUCTS];
  logic signed [HH_W-1:0] part_hh[PRODUCTS];

  always_ff @(posedge clk) begin
    for (int product = 0; product < PRODUCTS; product++) begin
      part_ll[product] <= factor_a[product][A_LO_W-1:0] * factor_b[product][B_LO_W-1:0];
      part_lh[product] <= LH_W'($signed(
          {1'b0, factor_a[product][A_LO_W-1:0]}
      )) * LH_W'($signed(
          factor_b[product][B_W-1:B_LO_W]
      ));
      part_hl[product] <= HL_W'($signed(
          factor_a[product][A_W-1:A_LO_W]
      )) * HL_W'($signed(
          {1'b0, factor_b[product][B_LO_W-1:0]}
      ));
      part_hh[product] <= HH_W'($signed(
          factor_a[product][A_W-1:A_LO_W]
      )) * HH_W'($signed(
          factor_b[product][B_W-1:B_LO_W]
      ));
    end
  end

  // CARRY-SAVE SUMS
  // The six terms of each output are reduced to a sum and a carry word
  // without carry propagation, so the only long carry chain is the final add.
  // The imaginary part subtracts by inverted terms and adds the three ones of
  // their two's complements as a constant.
  term_t corner[PRODUCTS];
  term_t middle_low[PRODUCTS];
  term_t middle_high[PRODUCTS];

  always_comb begin
    for (int product = 0; product < PRODUCTS; product++) begin
      corner[product]      = {part_hh[product], part_ll[product]};
      middle_low[product]  = P_W'(part_lh[product]) <<< B_LO_W;
      middle_high[product] = P_W'(part_hl[product]) <<< A_LO_W;
    end
  end

  function automatic term_t [1:0] compress(term_t x, term_t y, term_t z);
    term_t [1:0] result;
    result[0] = x ^ y ^ z;
    result[1] = ((x & y) | (x & z) | (y & z)) << 1;
    return result;
  endfunction

  function automatic term_t [1:0] reduce(terms_t terms);
    term_t [1:0] first;
    term_t [1:0] second;
    term_t [1:0] third;
    term_t [1:0] fourth;
    first  = compress(terms[0], terms[1], terms[2]);
    second = compress(terms[3], terms[4], terms[5]);
    third  = compress(first[0], first[1], second[0]);
    fourth = compress(third[0], third[1], second[1]);
    return compress(fourth[0], fourth[1], terms[6]);
  endfunction

  terms_t       real_terms;
  terms_t       imag_terms;
  term_t  [1:0] real_saved;
  term_t  [1:0] imag_saved;

  always_comb begin
    real_terms = {
      term_t'(0), middle_high[1], middle_low[1], corner[1], middle_high[0], middle_low[0], corner[0]
    };
    imag_terms = {
      term_t'(3),
      ~middle_high[3],
      ~middle_low[3],
      ~corner[3],
      middle_high[2],
      middle_low[2],
      corner[2]
    };
  end

  always_ff @(posedge clk) begin
    real_saved <= reduce(real_terms);
    imag_saved <= reduce(imag_terms);
  end

  // SUMS
  always_ff @(posedge clk) begin
    out_i <= $signed(real_saved[0] + real_saved[1]);
    out_q <= $signed(imag_saved[0] + imag_saved[1]);
  end

endmodule
