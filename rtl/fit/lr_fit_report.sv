// Status and record fields of a fitted window, rounded and saturated to the FIT record's formats.
module lr_fit_report
  import lr_pkg::*;
  import lr_fit_pkg::*;
(
    input  logic                       clk,
    input  logic                       capture,       // result registers take the fields
    input  fit_window_e                window,
    input  logic        [POINTS_W-1:0] points,
    input  logic signed [   EXP_W-1:0] scale,
    input  logic                       flagged,
    input  logic        [  FREQ_W-1:0] first_freq,
    input  logic                       degenerate,    // determinant too small, nothing else fitted
    input  logic                       fitted,        // the angle pass and its arithmetic ran
    input  logic        [ FREQ_W-1:0]  step,
    input  logic        [       30:0]  lo_units,      // LO_FREQ without the sideband
    input  logic        [       31:0]  residual_limit,
    input  logic        [STORE_W-1:0]  fixed   [FIXED_REGS],
    input  logic        [  FLAGS-1:0]  flags,
    input  logic        [        1:0]  cross_count[LEVELS],
    input  logic        [ANGLE_W-1:0]  theta_res,
    output fit_result_t                result
);

  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1) << (ANGLE_W - 1);

  function automatic logic [31:0] unsigned_32(logic [STORE_W-1:0] value);
    if (value[STORE_W-1]) begin
      return '0;
    end else if (value[STORE_W-2:32] != '0) begin
      return '1;
    end
    return value[31:0];
  endfunction

  function automatic logic [MANT_W-1:0] unsigned_mant(logic [STORE_W-1:0] value);
    if (value[STORE_W-1]) begin
      return '0;
    end else if (value[STORE_W-2:MANT_W] != '0) begin
      return '1;
    end
    return value[MANT_W-1:0];
  endfunction

  function automatic logic [MANT_W-1:0] signed_mant(logic [STORE_W-1:0] value);
    if ($signed(value) > $signed(STORE_W'({1'b0, {(MANT_W - 1) {1'b1}}}))) begin
      return {1'b0, {(MANT_W - 1) {1'b1}}};
    end else if ($signed(value) < -$signed(STORE_W'({1'b1, {(MANT_W - 1) {1'b0}}}))) begin
      return {1'b1, {(MANT_W - 1) {1'b0}}};
    end
    return value[MANT_W-1:0];
  endfunction

  // F0 WORD
  // n is the integer part of k0, and the word wraps modulo 2^32.
  logic [FREQ_W-1:0] f0_offset;

  lr_mul #(
      .A_W     (FREQ_W),
      .B_W     (FREQ_W),
      .P_W     (FREQ_W),
      .PART_MAX(10)
  ) u_f0 (
      .clk (clk),
      .load(1'b1),
      .a   (fixed[G_K0][FRAC_W+:FREQ_W]),
      .b   (step),
      .p   (f0_offset)
  );

  // STATUS
  fit_status_t status;
  logic        rejected;
  logic        crossed;
  logic [31:0] residual;

  assign residual = unsigned_32(fixed[G_RESIDUAL]);
  assign rejected = flagged || degenerate || (fitted && flags[FL_RADIUS_SMALL]);

  always_comb begin
    status                 = '0;
    status.flagged_points  = flagged;
    status.degenerate      = !flagged && rejected;
    status.no_crossing     = flags[FL_ORDER_LOW] || flags[FL_ORDER_HIGH];
    status.ambiguous       = 1'b0;
    for (int level = 0; level < LEVELS; level++) begin
      status.no_crossing = status.no_crossing || (cross_count[level] == 2'd0);
      status.ambiguous   = status.ambiguous || (cross_count[level] == 2'd2);
    end
    status.qi_not_positive = !status.no_crossing && flags[FL_QI_DENOM];
    status.no_lo           = !status.no_crossing && (lo_units == '0);
    status.residual_high   = residual > residual_limit;
    if (rejected) begin
      status.no_crossing     = 1'b0;
      status.ambiguous       = 1'b0;
      status.qi_not_positive = 1'b0;
      status.no_lo           = 1'b0;
      status.residual_high   = 1'b0;
    end
  end

  assign crossed = !rejected && !status.no_crossing;

  // PHI
  // The two angle sums run freely on the settled results, a cycle ahead of
  // the capture.
  logic [ANGLE_W-1:0] phi;

  always_ff @(posedge clk) begin
    phi <= theta_res + HALF_TURN - fixed[G_ARG_P][ANGLE_W-1:0];
  end

  // FIELDS
  always_ff @(posedge clk) begin
    if (capture) begin
      result        <= '0;
      result.status <= status;
      result.window <= window;
      result.points <= points;
      if (!rejected) begin
        result.residual <= residual;
        result.radius   <= unsigned_mant(fixed[G_RADIUS]);
        result.centre_i <= signed_mant(fixed[G_RECORD_X]);
        result.centre_q <= signed_mant(fixed[G_RECORD_Y]);
        result.exp      <= scale + EXP_W'(1);
      end
      if (crossed) begin
        result.f0_word  <= first_freq + f0_offset;
        result.f0_frac  <= fixed[G_K0][FRAC_W-1:0];
        result.phi      <= phi;
        result.diameter <= unsigned_32(fixed[G_DIAMETER]);
        result.p_mag    <= unsigned_mant(fixed[G_P_MAG]);
        if (!status.no_lo) begin
          result.ql <= unsigned_32(fixed[G_QL]);
          result.qc <= unsigned_32(fixed[G_QC]);
          if (!status.qi_not_positive) begin
            result.qi <= unsigned_32(fixed[G_QI]);
          end
        end
      end
    end
  end

endmodule
