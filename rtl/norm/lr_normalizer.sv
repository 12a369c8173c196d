// Removes the cable delay from each sweep point, divides by its reference and measures the magnitude.
module lr_normalizer
  import lr_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    // Common unit parameter, the slot field only passes through.
    parameter int unsigned NUM_SLOTS = 16
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic               clk,
    input logic               rst_n,
          lr_job_if.unit      job,
          lr_stream_if.sink   points,       // point_t
          lr_stream_if.sink   ref_entries,  // point_word_t
          lr_stream_if.source out,          // norm_point_t
    output point_word_t       fit_word      // normalized word of the point on out
);

  localparam int unsigned BUFFER_DEPTH = 64;
  localparam int unsigned LATENCY = 43;  // input register to result register
  localparam int unsigned ALIGN_EXP_W = 10;
  localparam int unsigned WIDE_EXP_W = 12;
  localparam int unsigned ROTATED_W = MANT_W + 2;
  localparam int unsigned PRODUCT_W = ROTATED_W + MANT_W + 1;
  localparam int unsigned RATIO_W = 29;  // cmul result with 20 bits dropped
  localparam int unsigned RECIP_W = 20;
  localparam int unsigned SCALED_W = 30;  // scaled result with 18 bits dropped
  localparam int unsigned VECTOR_W = MANT_W - 1 + 2 + 3;
  localparam logic [22:0] INV_GAIN = 23'd5094007;  // 2^23 / CORDIC gain of 14 iterations
  localparam logic [RECIP_W-1:0] RECIP_ONE = RECIP_W'(1) << (RECIP_W - 1);
  // Fixed scale of the datapath: result = scaled * 2^(zexp + rexp - denom_exp + 19)
  localparam int SCALE_EXP = 19;

  typedef struct packed {
    logic signed [MANT_W-1:0] mant_i;
    logic signed [MANT_W-1:0] mant_q;
    logic signed [EXP_W-1:0]  exp;
    logic [MAG_W-1:0]         mag;
    logic                     clamp;
  } result_t;

  // The reference stands in as exactly 1 when division is off, so the same
  // datapath serves both modes.
  localparam point_word_t UNIT_REF = '{
      mant_i: MANT_W'(1) <<< (MANT_W - 2),
      mant_q: '0,
      exp: -EXP_W'(MANT_W - 2),
      flags: '0
  };

  logic flush;
  logic divide;
  logic space;
  logic take;
  logic accept;

  assign flush = job.halt;
  assign divide = job.desc.divide;

  // INPUT JOIN
  assign take = rst_n && job.active && !job.halt && space && (!divide || ref_entries.valid);
  assign points.ready = take;
  assign ref_entries.ready = take && divide && points.valid;
  assign accept = points.valid && take;

  logic        [ LATENCY:0] valid_pipe;
  point_t                   point_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // The flags of a reference entry are not carried to the point.
  point_word_t              ref_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [MANT_W-1:0] in_point_i;
  logic signed [MANT_W-1:0] in_point_q;
  logic signed [ EXP_W-1:0] in_point_exp;
  logic signed [MANT_W-1:0] in_ref_i;
  logic signed [MANT_W-1:0] in_ref_q;
  logic signed [ EXP_W-1:0] in_ref_exp;

  assign point_data = points.data;
  assign ref_data   = divide ? ref_entries.data : UNIT_REF;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-1:0], accept};
    end
  end

  always_ff @(posedge clk) begin
    in_point_i   <= point_data.word.mant_i;
    in_point_q   <= point_data.word.mant_q;
    in_point_exp <= point_data.word.exp;
    in_ref_i     <= ref_data.mant_i;
    in_ref_q     <= ref_data.mant_q;
    in_ref_exp   <= ref_data.exp;
  end

  // ALIGNMENT AND RAMP ANGLE
  logic signed [     MANT_W-1:0] point_i;
  logic signed [     MANT_W-1:0] point_q;
  logic signed [ALIGN_EXP_W-1:0] point_exp;
  logic signed [     MANT_W-1:0] ref_i;
  logic signed [     MANT_W-1:0] ref_q;
  logic signed [ALIGN_EXP_W-1:0] ref_exp;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits above the angle wrap whole turns and bits below are fractions.
  logic signed [           55:0] ramp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [           31:0] angle;

  lr_norm_align #(
      .MANT_W   (MANT_W),
      .EXP_IN_W (EXP_W),
      .EXP_OUT_W(ALIGN_EXP_W)
  ) u_point_align (
      .clk    (clk),
      .in_i   (in_point_i),
      .in_q   (in_point_q),
      .in_exp (in_point_exp),
      .out_i  (point_i),
      .out_q  (point_q),
      .out_exp(point_exp)
  );

  lr_norm_align #(
      .MANT_W   (MANT_W),
      .EXP_IN_W (EXP_W),
      .EXP_OUT_W(ALIGN_EXP_W)
  ) u_ref_align (
      .clk    (clk),
      .in_i   (in_ref_i),
      .in_q   (in_ref_q),
      .in_exp (in_ref_exp),
      .out_i  (ref_i),
      .out_q  (ref_q),
      .out_exp(ref_exp)
  );

  // The ramp multiplier's operand registers take the frequency beside the
  // input registers and the cable delay from the job, so the multiplier does
  // not start at the register file. The delay has 8 fraction bits, so the
  // angle is bits 39:8 of the product, and only those bits are used.
  lr_mul #(
      .A_W     (FREQ_W),
      .B_W     (24),
      .B_SIGNED(1'b0),
      .P_W     (56)
  ) u_ramp (
      .clk (clk),
      .load(1'b1),
      .a   (point_data.freq),
      .b   (job.cfg.delay),
      .p   (ramp)
  );

  assign angle = ramp[39:8];

  // ROTATION
  logic signed [ROTATED_W-1:0] rotated_i;
  logic signed [ROTATED_W-1:0] rotated_q;

  lr_norm_rotate #(
      .IN_W (MANT_W),
      .GUARD(4)
  ) u_rotate (
      .clk  (clk),
      .in_i (point_i),
      .in_q (point_q),
      .angle(angle),
      .out_i(rotated_i),
      .out_q(rotated_q)
  );

  // REFERENCE GAIN
  // The reference is scaled by the inverse CORDIC gain here, off the critical
  // path, instead of correcting the rotated point.
  logic signed [MANT_W+22:0] ref_scaled_i;
  logic signed [MANT_W+22:0] ref_scaled_q;
  logic signed [ MANT_W-1:0] conj_i;
  logic signed [ MANT_W-1:0] conj_q;

  lr_mul #(
      .A_W     (MANT_W),
      .B_W     (23),
      .B_SIGNED(1'b0)
  ) u_ref_gain_i (
      .clk (clk),
      .load(1'b1),
      .a   (ref_i),
      .b   (INV_GAIN),
      .p   (ref_scaled_i)
  );

  lr_mul #(
      .A_W     (MANT_W),
      .B_W     (23),
      .B_SIGNED(1'b0)
  ) u_ref_gain_q (
      .clk (clk),
      .load(1'b1),
      .a   (ref_q),
      .b   (INV_GAIN),
      .p   (ref_scaled_q)
  );

  // The complex multiplier's operand registers are the last stage of the wait.
  lr_norm_delay #(
      .WIDTH (2 * MANT_W),
      .STAGES(11)
  ) u_ref_delay (
      .clk(clk),
      .in ({MANT_W'(ref_scaled_i >>> 23), MANT_W'(ref_scaled_q >>> 23)}),
      .out({conj_i, conj_q})
  );

  // DIVISOR AND RECIPROCAL
  logic        [     MANT_W-1:0] denom_mant;
  logic signed [ALIGN_EXP_W-1:0] denom_exp;
  logic                          clamp;
  logic        [    RECIP_W-1:0] recip;
  logic        [    RECIP_W-1:0] recip_early;
  logic        [    RECIP_W-1:0] recip_used;

  lr_norm_divisor #(
      .MANT_W(MANT_W),
      .EXP_W (ALIGN_EXP_W)
  ) u_divisor (
      .clk       (clk),
      .divide    (divide),
      .clamp_mant(job.cfg.clamp_mant),
      .clamp_exp (job.cfg.clamp_exp),
      .ref_i     (ref_i),
      .ref_q     (ref_q),
      .ref_exp   (ref_exp),
      .denom_mant(denom_mant),
      .denom_exp (denom_exp),
      .clamp     (clamp)
  );

  lr_norm_recip u_recip (
      .clk       (clk),
      .in_mant   (denom_mant),
      .recip_mant(recip)
  );

  // The reciprocal waits for the seven stages that the rotation gained. The
  // divide bit selects it before the wait, to keep the job register off the
  // scaling multipliers.
  assign recip_early = divide ? recip : RECIP_ONE;

  lr_norm_delay #(
      .WIDTH (RECIP_W),
      .STAGES(7)
  ) u_recip_delay (
      .clk(clk),
      .in (recip_early),
      .out(recip_used)
  );

  // EXPONENT
  logic signed [WIDE_EXP_W-1:0] pair_exp;
  logic signed [WIDE_EXP_W-1:0] pair_exp_late;
  logic signed [WIDE_EXP_W-1:0] ratio_exp;
  logic signed [WIDE_EXP_W-1:0] scaled_exp;

  always_ff @(posedge clk) begin
    pair_exp  <= WIDE_EXP_W'(point_exp) + WIDE_EXP_W'(ref_exp) + WIDE_EXP_W'(SCALE_EXP);
    ratio_exp <= pair_exp_late - WIDE_EXP_W'(denom_exp);
  end

  lr_norm_delay #(
      .WIDTH (WIDE_EXP_W),
      .STAGES(4)
  ) u_pair_exp_delay (
      .clk(clk),
      .in (pair_exp),
      .out(pair_exp_late)
  );

  lr_norm_delay #(
      .WIDTH (WIDE_EXP_W),
      .STAGES(15)
  ) u_ratio_exp_delay (
      .clk(clk),
      .in (ratio_exp),
      .out(scaled_exp)
  );

  // COMPLEX MULTIPLY AND SCALE
  logic signed [      PRODUCT_W-1:0] product_i;
  logic signed [      PRODUCT_W-1:0] product_q;
  logic signed [        RATIO_W-1:0] ratio_i;
  logic signed [        RATIO_W-1:0] ratio_q;
  logic signed [RATIO_W+RECIP_W-1:0] scaled_full_i;
  logic signed [RATIO_W+RECIP_W-1:0] scaled_full_q;

  lr_norm_cmul #(
      .A_W(ROTATED_W),
      .B_W(MANT_W)
  ) u_cmul (
      .clk    (clk),
      .point_i(rotated_i),
      .point_q(rotated_q),
      .ref_i  (conj_i),
      .ref_q  (conj_q),
      .out_i  (product_i),
      .out_q  (product_q)
  );

  assign ratio_i = RATIO_W'(product_i >>> 20);
  assign ratio_q = RATIO_W'(product_q >>> 20);

  lr_mul #(
      .A_W     (RATIO_W),
      .B_W     (RECIP_W),
      .B_SIGNED(1'b0)
  ) u_scale_i (
      .clk (clk),
      .load(1'b1),
      .a   (ratio_i),
      .b   (recip_used),
      .p   (scaled_full_i)
  );

  lr_mul #(
      .A_W     (RATIO_W),
      .B_W     (RECIP_W),
      .B_SIGNED(1'b0)
  ) u_scale_q (
      .clk (clk),
      .load(1'b1),
      .a   (ratio_q),
      .b   (recip_used),
      .p   (scaled_full_q)
  );

  // RENORMALIZATION
  logic        [    MANT_W-2:0] norm_mag_i;
  logic        [    MANT_W-2:0] norm_mag_q;
  logic signed [WIDE_EXP_W-1:0] norm_exp;
  logic                         norm_zero;
  logic signed [    MANT_W-1:0] norm_i;
  logic signed [    MANT_W-1:0] norm_q;
  logic signed [     EXP_W-1:0] norm_word_exp;

  lr_norm_bfp #(
      .IN_W (SCALED_W),
      .EXP_W(WIDE_EXP_W)
  ) u_bfp (
      .clk     (clk),
      .in_i    (SCALED_W'(scaled_full_i >>> 18)),
      .in_q    (SCALED_W'(scaled_full_q >>> 18)),
      .in_exp  (scaled_exp),
      .mag_i   (norm_mag_i),
      .mag_q   (norm_mag_q),
      .full_exp(norm_exp),
      .zero    (norm_zero),
      .out_i   (norm_i),
      .out_q   (norm_q),
      .out_exp (norm_word_exp)
  );

  // MAGNITUDE
  logic        [  VECTOR_W-1:0] vector_mag;
  logic signed [WIDE_EXP_W-1:0] vector_exp;
  logic                         vector_zero;
  logic        [     MAG_W-1:0] mag;
  /* verilator lint_off UNUSEDSIGNAL */
  // The magnitude alone is needed, and the angle stays zero with the default parameters.
  logic        [           31:0] vector_angle;
  /* verilator lint_on UNUSEDSIGNAL */

  lr_norm_vector #(
      .IN_W (MANT_W - 1),
      .GUARD(3)
  ) u_vector (
      .clk      (clk),
      .in_x     (norm_mag_i),
      .in_y     (norm_mag_q),
      .magnitude(vector_mag),
      .angle    (vector_angle)
  );

  lr_norm_delay #(
      .WIDTH (WIDE_EXP_W + 1),
      .STAGES(12)
  ) u_vector_exp_delay (
      .clk(clk),
      .in ({norm_zero, norm_exp}),
      .out({vector_zero, vector_exp})
  );

  lr_norm_fixed #(
      .IN_W (VECTOR_W),
      .EXP_W(WIDE_EXP_W)
  ) u_fixed (
      .clk      (clk),
      .in_mag   (vector_mag),
      .in_exp   (vector_exp),
      .in_zero  (vector_zero),
      .mag_shift(job.cfg.mag_shift),
      .mag      (mag)
  );

  // RESULT
  logic signed [MANT_W-1:0] result_i;
  logic signed [MANT_W-1:0] result_q;
  logic signed [ EXP_W-1:0] result_exp;
  logic                     result_clamp;
  result_t                  result;

  lr_norm_delay #(
      .WIDTH (2 * MANT_W + EXP_W),
      .STAGES(17)
  ) u_word_delay (
      .clk(clk),
      .in ({norm_i, norm_q, norm_word_exp}),
      .out({result_i, result_q, result_exp})
  );

  lr_norm_delay #(
      .WIDTH (1),
      .STAGES(36)
  ) u_clamp_delay (
      .clk(clk),
      .in (clamp),
      .out(result_clamp)
  );

  assign result.mant_i = result_i;
  assign result.mant_q = result_q;
  assign result.exp    = result_exp;
  assign result.mag    = mag;
  assign result.clamp  = result_clamp;

  // OUTPUT BUFFER
  // Valid is masked in reset so that nothing is handed out in the first
  // cycle of a synchronous reset.
  logic buffer_valid;

  assign out.valid = buffer_valid && rst_n;

  point_t       out_point;
  result_t      out_result;
  point_flags_t out_flags;

  lr_norm_buffer #(
      .DEPTH   (BUFFER_DEPTH),
      .META_W  ($bits(point_t)),
      .RESULT_W($bits(result_t))
  ) u_buffer (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .space       (space),
      .meta_write  (accept),
      .meta_data   (point_data),
      .result_write(valid_pipe[LATENCY]),
      .result_data (result),
      .out_valid   (buffer_valid),
      .out_ready   (out.ready),
      .out_meta    (out_point),
      .out_result  (out_result)
  );

  norm_point_t out_data;

  always_comb begin
    out_flags           = out_point.word.flags;
    out_flags.clamp     = out_point.word.flags.clamp || out_result.clamp;
    out_data.word       = out_point.word;
    out_data.word.flags = out_flags;
    if (job.desc.trace_normalized) begin
      out_data.word.mant_i = out_result.mant_i;
      out_data.word.mant_q = out_result.mant_q;
      out_data.word.exp    = out_result.exp;
    end
    out_data.mag        = out_result.mag;
    out_data.slot       = out_point.slot;
    out_data.slot_pos   = out_point.slot_pos;
    out_data.step       = out_point.step;
    out_data.freq       = out_point.freq;
    out_data.last       = out_point.last;
    out_data.sweep_last = out_point.sweep_last;
  end

  assign out.data = out_data;

  // FIT WORD
  // The circle fit needs the normalized word whatever the trace bit selects.
  always_comb begin
    fit_word.mant_i = out_result.mant_i;
    fit_word.mant_q = out_result.mant_q;
    fit_word.exp    = out_result.exp;
    fit_word.flags  = out_flags;
  end

endmodule
