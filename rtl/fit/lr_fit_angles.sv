// Radius sums, reference angle and level crossings of a window's end and angle passes.
module lr_fit_angles
  import lr_pkg::*;
  import lr_fit_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,           // first cycle of a pass, and a drop
    input  logic                              ends_pass,       // held through the pass and its drain
    input  logic                              angle_pass,
    input  logic                              point_valid,
    input  logic        [    FIT_COORD_W-1:0] point_x,         // signed
    input  logic        [    FIT_COORD_W-1:0] point_y,
    input  logic        [         STEP_W-1:0] point_index,     // RF position
    input  logic        [      CENTRED_W-1:0] centre_x,        // signed, MEAN_FRAC_W fraction bits
    input  logic        [      CENTRED_W-1:0] centre_y,
    input  logic        [                4:0] shift,
    // vectoring CORDIC, lent to the sequencer between passes
    input  logic                              borrow,
    input  logic        [       VECTOR_W-1:0] borrow_x,        // signed
    input  logic        [       VECTOR_W-1:0] borrow_y,
    output logic        [       RADIUS_W-1:0] vector_magnitude,
    output logic        [        ANGLE_W-1:0] vector_angle,
    // results
    output logic        [        ANGLE_W-1:0] theta_ref,
    output logic        [       RADIUS_W-1:0] radius_ref,      // first entry's radius
    output logic        [   RADIUS_ACC_W-1:0] sum_r,           // signed, radii less radius_ref
    output logic        [RADIUS_SQ_ACC_W-1:0] sum_r2,
    output logic        [       CROSS_W-1:0]  cross_num  [LEVELS],  // psi_a - L, signed
    output logic        [       CROSS_W-1:0]  cross_den  [LEVELS],  // psi_a - psi_b, signed
    output logic        [         STEP_W-1:0] cross_t    [LEVELS],
    output logic        [                1:0] cross_count[LEVELS],  // crossings, 2 for two or more
    output logic                              busy
);

  localparam int unsigned DIFF_W = CENTRED_W + 1;
  localparam int unsigned VECTOR_LATENCY = VECTOR_ITERATIONS + 2;
  localparam int unsigned AT_VECTOR = 2;  // stage of the CORDIC input
  localparam int unsigned AT_POLAR = AT_VECTOR + VECTOR_LATENCY;
  localparam int unsigned AT_PSI = AT_POLAR + 1;
  localparam int unsigned AT_OFFSET = AT_POLAR + 1;
  localparam int unsigned AT_SQUARE = AT_OFFSET + 3;
  localparam int unsigned STAGES = AT_SQUARE + 1;
  localparam logic signed [VECTOR_W-1:0] VECTOR_MAX = {1'b0, {(VECTOR_W - 1) {1'b1}}};
  localparam logic [ANGLE_W-1:0] QUARTER_TURN = ANGLE_W'(1) << (ANGLE_W - 2);
  localparam logic [CROSS_W-1:0] HALF_TURN_DOWN = {2'b11, {(ANGLE_W - 1) {1'b0}}};
  localparam logic [ANGLE_W-1:0] LEVEL[LEVELS] = '{QUARTER_TURN, '0, -QUARTER_TURN};

  logic              valid[STAGES];
  logic [STEP_W-1:0] index[AT_PSI+1];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid <= '{default: 1'b0};
    end else begin
      valid[0] <= point_valid && (ends_pass || angle_pass);
      for (int stage = 1; stage < STAGES; stage++) begin
        valid[stage] <= valid[stage-1];
      end
    end
  end

  always_comb begin
    busy = 1'b0;
    for (int stage = 0; stage < STAGES; stage++) begin
      busy = busy || valid[stage];
    end
  end

  // CENTRED COORDINATES
  logic signed [FIT_COORD_W-1:0] x;
  logic signed [FIT_COORD_W-1:0] y;
  logic signed [     DIFF_W-1:0] offset_x;
  logic signed [     DIFF_W-1:0] offset_y;
  logic signed [     DIFF_W-1:0] shifted_x;
  logic signed [     DIFF_W-1:0] shifted_y;
  logic signed [   VECTOR_W-1:0] du;
  logic signed [   VECTOR_W-1:0] dv;

  always_ff @(posedge clk) begin
    x        <= point_x;
    y        <= point_y;
    index[0] <= point_index;
    offset_x <= (DIFF_W'(x) <<< MEAN_FRAC_W) - DIFF_W'($signed(centre_x));
    offset_y <= (DIFF_W'(y) <<< MEAN_FRAC_W) - DIFF_W'($signed(centre_y));
    for (int stage = 1; stage <= AT_PSI; stage++) begin
      index[stage] <= index[stage-1];
    end
  end

  assign shifted_x = offset_x >>> shift;
  assign shifted_y = offset_y >>> shift;

  // A centre far outside a short arc would not fit, and is held at the limit.
  function automatic logic signed [VECTOR_W-1:0] limit(logic signed [DIFF_W-1:0] value);
    if (value > DIFF_W'(VECTOR_MAX)) begin
      return VECTOR_MAX;
    end else if (value < -DIFF_W'(VECTOR_MAX)) begin
      return -VECTOR_MAX;
    end
    return VECTOR_W'(value);
  endfunction

  always_ff @(posedge clk) begin
    du <= limit(shifted_x);
    dv <= limit(shifted_y);
  end

  // POLAR FORM
  lr_fit_vector u_vector (
      .clk      (clk),
      .in_x     (borrow ? $signed(borrow_x) : du),
      .in_y     (borrow ? $signed(borrow_y) : dv),
      .magnitude(vector_magnitude),
      .angle    (vector_angle)
  );

  // REFERENCE ANGLE
  // The half gap is taken from the wrapped difference, so the reference lies
  // opposite the middle of the gap between the first and the last entry.
  logic [ANGLE_W-1:0] theta_first;
  logic [ANGLE_W-1:0] theta_last;
  logic [ANGLE_W-1:0] half_gap;
  logic [ANGLE_W-1:0] theta_gap;

  always_ff @(posedge clk) begin
    if (valid[AT_POLAR] && ends_pass) begin
      if (index[AT_POLAR] == '0) begin
        theta_first <= vector_angle;
        radius_ref  <= vector_magnitude;
      end else begin
        theta_last <= vector_angle;
      end
    end
  end

  assign theta_gap = theta_last - theta_first;

  always_ff @(posedge clk) begin
    half_gap  <= ANGLE_W'($signed(theta_gap) >>> 1);
    theta_ref <= (theta_first + half_gap) ^ (ANGLE_W'(1) << (ANGLE_W - 1));
  end

  // RADIUS SUMS
  // The radii are summed less the first entry's, so that the residual's
  // variance is not the small difference of two large terms.
  logic signed [  RADIUS_W:0] offset;
  logic        [2*RADIUS_W+1:0] square;

  always_ff @(posedge clk) begin
    offset <= (RADIUS_W + 1)'(vector_magnitude) - (RADIUS_W + 1)'(radius_ref);
  end

  lr_mul #(
      .A_W(RADIUS_W + 1),
      .B_W(RADIUS_W + 1)
  ) u_square (
      .clk (clk),
      .load(1'b1),
      .a   (offset),
      .b   (offset),
      .p   (square)
  );

  always_ff @(posedge clk) begin
    if (clear) begin
      sum_r  <= '0;
      sum_r2 <= '0;
    end else begin
      if (valid[AT_OFFSET] && angle_pass) begin
        sum_r <= sum_r + RADIUS_ACC_W'(offset);
      end
      if (valid[AT_SQUARE] && angle_pass) begin
        sum_r2 <= sum_r2 + RADIUS_SQ_ACC_W'(square[2*RADIUS_W-1:0]);
      end
    end
  end

  // CROSSINGS
  // Neighbours in RF order are compared with each level. A pair whose angles
  // differ by half a turn or more straddles the gap and crosses nothing.
  logic signed [ANGLE_W-1:0] psi;
  logic signed [ANGLE_W-1:0] psi_before;
  logic [STEP_W-1:0] index_before;
  logic have_before;
  logic signed [CROSS_W-1:0] step_psi;
  logic near;
  logic hit[LEVELS];
  logic hit_held[LEVELS];
  logic signed [CROSS_W-1:0] num_held[LEVELS];
  logic signed [CROSS_W-1:0] den_held;
  logic [STEP_W-1:0] t_held;

  always_ff @(posedge clk) begin
    psi <= vector_angle - theta_ref;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      have_before <= 1'b0;
    end else if (valid[AT_PSI] && angle_pass) begin
      have_before <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid[AT_PSI]) begin
      psi_before   <= psi;
      index_before <= index[AT_PSI];
    end
  end

  assign step_psi = CROSS_W'(psi_before) - CROSS_W'(psi);
  assign near = (step_psi[CROSS_W-1] == step_psi[CROSS_W-2]) && (step_psi != HALF_TURN_DOWN);

  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      hit[level] = near && have_before && valid[AT_PSI] && angle_pass
          && (((psi_before >= $signed(LEVEL[level])) && ($signed(LEVEL[level]) > psi))
          || ((psi_before < $signed(LEVEL[level])) && ($signed(LEVEL[level]) <= psi)));
    end
  end

  always_ff @(posedge clk) begin
    for (int level = 0; level < LEVELS; level++) begin
      hit_held[level] <= hit[level];
      num_held[level] <= CROSS_W'(psi_before) - CROSS_W'($signed(LEVEL[level]));
    end
    den_held <= step_psi;
    t_held   <= index_before;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cross_count <= '{default: '0};
    end else begin
      for (int level = 0; level < LEVELS; level++) begin
        if (hit_held[level] && cross_count[level] != 2'd2) begin
          cross_count[level] <= cross_count[level] + 2'd1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int level = 0; level < LEVELS; level++) begin
      if (hit_held[level] && cross_count[level] == 2'd0) begin
        cross_num[level] <= num_held[level];
        cross_den[level] <= den_held;
        cross_t[level]   <= t_held;
      end
    end
  end

endmodule
