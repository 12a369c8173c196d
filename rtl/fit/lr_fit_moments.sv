// Mean and centred moment sums of a window's passes, one point per cycle.
module lr_fit_moments
  import lr_pkg::*;
  import lr_fit_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,        // first cycle of a pass, and a drop
    input  logic                           mean_pass,
    input  logic                           moment_pass,
    input  logic                           point_valid,
    input  logic        [FIT_COORD_W-1:0]  point_x,      // signed
    input  logic        [FIT_COORD_W-1:0]  point_y,
    input  logic        [ CENTRED_W-1:0]   mean_x,       // signed, MEAN_FRAC_W fraction bits
    input  logic        [ CENTRED_W-1:0]   mean_y,
    input  logic        [           4:0]   shift,        // right shift of the centred coordinates
    output logic        [MEAN_ACC_W-1:0]   sum_x,        // signed
    output logic        [MEAN_ACC_W-1:0]   sum_y,
    output logic        [FIT_COORD_W:0]    span,         // larger of the two coordinate ranges
    output logic        [SQUARE_ACC_W-1:0] suu,          // signed
    output logic        [SQUARE_ACC_W-1:0] svv,
    output logic        [SQUARE_ACC_W-1:0] suv,
    output logic        [  CUBE_ACC_W-1:0] suw,
    output logic        [  CUBE_ACC_W-1:0] svw,
    output logic                           busy          // points still in the pipeline
);

  localparam int unsigned STAGES = 10;
  localparam int unsigned DELAYS = 5;  // centred coordinate to the third moments' multipliers
  localparam logic signed [FIT_COORD_W-1:0] COORD_MAX = {1'b0, {(FIT_COORD_W - 1) {1'b1}}};
  localparam logic signed [MOMENT_W-1:0] MOMENT_MAX = {1'b0, {(MOMENT_W - 1) {1'b1}}};

  logic valid[STAGES];

  // INPUT
  logic signed [FIT_COORD_W-1:0] x;
  logic signed [FIT_COORD_W-1:0] y;
  logic                          mean_valid;

  always_ff @(posedge clk) begin
    x <= point_x;
    y <= point_y;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid      <= '{default: 1'b0};
      mean_valid <= 1'b0;
    end else begin
      valid[0]   <= point_valid && moment_pass;
      mean_valid <= point_valid && mean_pass;
      for (int stage = 1; stage < STAGES; stage++) begin
        valid[stage] <= valid[stage-1];
      end
    end
  end

  always_comb begin
    busy = mean_valid;
    for (int stage = 0; stage < STAGES; stage++) begin
      busy = busy || valid[stage];
    end
  end

  // MEAN PASS
  logic signed [FIT_COORD_W-1:0] low_x;
  logic signed [FIT_COORD_W-1:0] high_x;
  logic signed [FIT_COORD_W-1:0] low_y;
  logic signed [FIT_COORD_W-1:0] high_y;
  logic        [  FIT_COORD_W:0] range_x;
  logic        [  FIT_COORD_W:0] range_y;

  always_ff @(posedge clk) begin
    if (clear) begin
      sum_x  <= '0;
      sum_y  <= '0;
      low_x  <= COORD_MAX;
      high_x <= ~COORD_MAX;
      low_y  <= COORD_MAX;
      high_y <= ~COORD_MAX;
    end else if (mean_valid) begin
      sum_x  <= sum_x + MEAN_ACC_W'(x);
      sum_y  <= sum_y + MEAN_ACC_W'(y);
      low_x  <= (x < low_x) ? x : low_x;
      high_x <= (x > high_x) ? x : high_x;
      low_y  <= (y < low_y) ? y : low_y;
      high_y <= (y > high_y) ? y : high_y;
    end
  end

  assign range_x = (FIT_COORD_W + 1)'(high_x) - (FIT_COORD_W + 1)'(low_x);
  assign range_y = (FIT_COORD_W + 1)'(high_y) - (FIT_COORD_W + 1)'(low_y);
  assign span    = (range_x > range_y) ? range_x : range_y;

  // CENTRING
  // The mean is taken off with its fraction bits, and the result shifted so
  // that the window's span fits SPAN_W bits.
  logic signed [CENTRED_W-1:0] centred_x;
  logic signed [CENTRED_W-1:0] centred_y;
  logic signed [CENTRED_W-1:0] shifted_x;
  logic signed [CENTRED_W-1:0] shifted_y;
  logic signed [ MOMENT_W-1:0] u          [DELAYS];
  logic signed [ MOMENT_W-1:0] v          [DELAYS];

  always_ff @(posedge clk) begin
    centred_x <= (CENTRED_W'(x) <<< MEAN_FRAC_W) - $signed(mean_x);
    centred_y <= (CENTRED_W'(y) <<< MEAN_FRAC_W) - $signed(mean_y);
  end

  assign shifted_x = centred_x >>> shift;
  assign shifted_y = centred_y >>> shift;

  function automatic logic signed [MOMENT_W-1:0] limit(logic signed [CENTRED_W-1:0] value);
    if (value > CENTRED_W'(MOMENT_MAX)) begin
      return MOMENT_MAX;
    end else if (value < -CENTRED_W'(MOMENT_MAX)) begin
      return -MOMENT_MAX;
    end
    return MOMENT_W'(value);
  endfunction

  always_ff @(posedge clk) begin
    u[0] <= limit(shifted_x);
    v[0] <= limit(shifted_y);
    for (int stage = 1; stage < DELAYS; stage++) begin
      u[stage] <= u[stage-1];
      v[stage] <= v[stage-1];
    end
  end

  // SECOND MOMENTS
  logic signed [SQUARE_W-1:0] uu;
  logic signed [SQUARE_W-1:0] vv;
  logic signed [SQUARE_W-1:0] uv;

  lr_mul #(
      .A_W(MOMENT_W),
      .B_W(MOMENT_W)
  ) u_mul_uu (
      .clk (clk),
      .load(1'b1),
      .a   (u[0]),
      .b   (u[0]),
      .p   (uu)
  );

  lr_mul #(
      .A_W(MOMENT_W),
      .B_W(MOMENT_W)
  ) u_mul_vv (
      .clk (clk),
      .load(1'b1),
      .a   (v[0]),
      .b   (v[0]),
      .p   (vv)
  );

  lr_mul #(
      .A_W(MOMENT_W),
      .B_W(MOMENT_W)
  ) u_mul_uv (
      .clk (clk),
      .load(1'b1),
      .a   (u[0]),
      .b   (v[0]),
      .p   (uv)
  );

  // The squares are non-negative, so the weight is taken unsigned and its
  // low bits are dropped to keep the third moments narrow.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SQUARE_W:0] weight_full;  // the low WEIGHT_DROP bits are left out
  /* verilator lint_on UNUSEDSIGNAL */
  logic [KEPT_W:0] weight;

  assign weight_full = (SQUARE_W + 1)'($unsigned(uu)) + (SQUARE_W + 1)'($unsigned(vv));

  always_ff @(posedge clk) begin
    weight <= weight_full[SQUARE_W:WEIGHT_DROP];
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      suu <= '0;
      svv <= '0;
      suv <= '0;
    end else if (valid[5]) begin
      suu <= suu + SQUARE_ACC_W'(uu);
      svv <= svv + SQUARE_ACC_W'(vv);
      suv <= suv + SQUARE_ACC_W'(uv);
    end
  end

  // THIRD MOMENTS
  // Parts of at most 9 bits shorten the partial products, which were near
  // the clock in synthesis with the default parts.
  logic signed [CUBE_W:0] uw;
  logic signed [CUBE_W:0] vw;

  lr_mul #(
      .A_W     (MOMENT_W),
      .B_W     (KEPT_W + 1),
      .B_SIGNED(1'b0),
      .P_W     (CUBE_W + 1),
      .PART_MAX(9)
  ) u_mul_uw (
      .clk (clk),
      .load(1'b1),
      .a   (u[DELAYS-1]),
      .b   (weight),
      .p   (uw)
  );

  lr_mul #(
      .A_W     (MOMENT_W),
      .B_W     (KEPT_W + 1),
      .B_SIGNED(1'b0),
      .P_W     (CUBE_W + 1),
      .PART_MAX(9)
  ) u_mul_vw (
      .clk (clk),
      .load(1'b1),
      .a   (v[DELAYS-1]),
      .b   (weight),
      .p   (vw)
  );

  always_ff @(posedge clk) begin
    if (clear) begin
      suw <= '0;
      svw <= '0;
    end else if (valid[9]) begin
      suw <= suw + CUBE_ACC_W'(uw);
      svw <= svw + CUBE_ACC_W'(vw);
    end
  end

endmodule
