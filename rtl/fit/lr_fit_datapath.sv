// Circle fit of one stored window at a time: passes over the window, sequencer and result.
module lr_fit_datapath
  import lr_pkg::*;
  import lr_fit_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
           lr_job_if.unit            job,
    input  logic                     window_valid,
    output logic                     window_ready,
    input  fit_window_t              window,
    output logic                     pass_start,
    output logic                     pass_ends,
    input  logic                     pass_valid,
    // Passes are counted, and the last flag is only checked by the checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input  fit_point_t               pass_point,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     window_done,
    output logic                     result_valid,
    output logic        [SLOT_W-1:0] result_slot,
    output fit_result_t              result,
    output logic                     busy
);

  localparam int unsigned REPORT_WAIT = 4;  // the f0 word's multiplier and the result register

  typedef enum logic [3:0] {
    S_IDLE,
    S_MEAN_START,
    S_MEAN,
    S_MEAN_MATH,
    S_MOMENT_START,
    S_MOMENT,
    S_CENTRE_MATH,
    S_ENDS_START,
    S_ENDS,
    S_ANGLE_START,
    S_ANGLE,
    S_CLOSE_MATH,
    S_REPORT
  } state_e;

  state_e                    state;
  fit_window_t               held;
  logic                      drop;
  logic                      accept;
  logic                      clear;
  logic        [POINTS_W-1:0] seen;
  logic        [POINTS_W-1:0] expected;
  logic                      pass_over;
  logic                      fitted;
  logic                      degenerate;
  logic        [        2:0] report_count;

  assign drop         = !rst_n || job.start || job.halt;
  assign window_ready = (state == S_IDLE) && !window_done && !job.start && !job.halt;
  assign accept       = window_valid && window_ready;
  assign clear        = drop || accept;
  assign busy         = (state != S_IDLE) || window_done;
  assign result_slot  = held.slot;

  // PASSES
  logic moments_busy;
  logic angles_busy;
  logic seq_start;
  logic [SEQ_PC_W-1:0] seq_pc;
  logic seq_done;
  logic [STORE_W-1:0] fixed[FIXED_REGS];
  logic [FLAGS-1:0] flags;

  always_comb begin
    pass_start = 1'b0;
    pass_ends  = 1'b0;
    case (state)
      S_MEAN_START, S_MOMENT_START, S_ANGLE_START: pass_start = 1'b1;
      S_ENDS_START: begin
        pass_start = 1'b1;
        pass_ends  = 1'b1;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (pass_start) begin
      seen     <= '0;
      expected <= (state == S_ENDS_START) ? POINTS_W'(2) : held.points;
    end else if (pass_valid) begin
      seen <= seen + POINTS_W'(1);
    end
  end

  assign pass_over = (seen == expected) && !moments_busy && !angles_busy;

  // SHIFT
  // The centred coordinates are shifted right so that the window's span
  // fits SPAN_W bits, and never left.
  logic [FIT_COORD_W:0] span;
  logic [5:0] span_bits;
  logic signed [FLT_EXP_W-1:0] scale_exp;  // q, a centred unit in coordinate units
  logic [4:0] shift;

  always_comb begin
    span_bits = '0;
    for (int bit_index = 0; bit_index <= FIT_COORD_W; bit_index++) begin
      if (span[bit_index]) begin
        span_bits = 6'(bit_index + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_MEAN && pass_over) begin
      if (span_bits + 6'(MEAN_FRAC_W) > 6'(SPAN_W)) begin
        scale_exp <= FLT_EXP_W'(span_bits) - FLT_EXP_W'(SPAN_W);
        shift     <= 5'(span_bits + 6'(MEAN_FRAC_W) - 6'(SPAN_W));
      end else begin
        scale_exp <= -FLT_EXP_W'(MEAN_FRAC_W);
        shift     <= '0;
      end
    end
  end

  // MEAN AND MOMENTS
  logic [MEAN_ACC_W-1:0] sum_x;
  logic [MEAN_ACC_W-1:0] sum_y;
  logic [SQUARE_ACC_W-1:0] suu;
  logic [SQUARE_ACC_W-1:0] svv;
  logic [SQUARE_ACC_W-1:0] suv;
  logic [CUBE_ACC_W-1:0] suw;
  logic [CUBE_ACC_W-1:0] svw;

  lr_fit_moments u_moments (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .mean_pass  (state == S_MEAN),
      .moment_pass(state == S_MOMENT),
      .point_valid(pass_valid),
      .point_x    (pass_point.x),
      .point_y    (pass_point.y),
      .mean_x     (CENTRED_W'(fixed[G_MEAN_X])),
      .mean_y     (CENTRED_W'(fixed[G_MEAN_Y])),
      .shift      (shift),
      .sum_x      (sum_x),
      .sum_y      (sum_y),
      .span       (span),
      .suu        (suu),
      .svv        (svv),
      .suv        (suv),
      .suw        (suw),
      .svw        (svw),
      .busy       (moments_busy)
  );

  // ANGLES
  // The centre is held at the limits of the centring width.
  function automatic logic [CENTRED_W-1:0] centre_limit(logic [STORE_W-1:0] value);
    localparam logic [CENTRED_W-1:0] MOST = {1'b0, {(CENTRED_W - 1) {1'b1}}};
    if ($signed(value) > $signed(STORE_W'(MOST))) begin
      return MOST;
    end else if ($signed(value) < -$signed(STORE_W'(MOST))) begin
      return -MOST;
    end
    return value[CENTRED_W-1:0];
  endfunction

  logic borrow;
  logic [VECTOR_W-1:0] borrow_x;
  logic [VECTOR_W-1:0] borrow_y;
  logic [RADIUS_W-1:0] vector_magnitude;
  logic [ANGLE_W-1:0] vector_angle;
  logic [ANGLE_W-1:0] theta_ref;
  logic [ANGLE_W-1:0] theta_res;
  logic [RADIUS_W-1:0] radius_ref;
  logic [RADIUS_ACC_W-1:0] sum_r;
  logic [RADIUS_SQ_ACC_W-1:0] sum_r2;
  logic [CROSS_W-1:0] cross_num[LEVELS];
  logic [CROSS_W-1:0] cross_den[LEVELS];
  logic [STEP_W-1:0] cross_t[LEVELS];
  logic [1:0] cross_count[LEVELS];

  lr_fit_angles u_angles (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .ends_pass       (state == S_ENDS),
      .angle_pass      (state == S_ANGLE),
      .point_valid     (pass_valid),
      .point_x         (pass_point.x),
      .point_y         (pass_point.y),
      .point_index     (pass_point.index),
      .centre_x        (centre_limit(fixed[G_CENTRE_X])),
      .centre_y        (centre_limit(fixed[G_CENTRE_Y])),
      .shift           (shift),
      .borrow          (borrow),
      .borrow_x        (borrow_x),
      .borrow_y        (borrow_y),
      .vector_magnitude(vector_magnitude),
      .vector_angle    (vector_angle),
      .theta_ref       (theta_ref),
      .radius_ref      (radius_ref),
      .sum_r           (sum_r),
      .sum_r2          (sum_r2),
      .cross_num       (cross_num),
      .cross_den       (cross_den),
      .cross_t         (cross_t),
      .cross_count     (cross_count),
      .busy            (angles_busy)
  );

  // SEQUENCER SOURCES
  logic [FIXED_W-1:0] sources[2**REG_W];
  logic reversed;
  logic lower;

  assign reversed = held.reversed;
  assign lower    = job.cfg.lo_freq[31];

  always_comb begin
    sources                = '{default: '0};
    sources[SRC_ONE]       = FIXED_W'(1);
    sources[SRC_COUNT]     = FIXED_W'(held.points);
    sources[SRC_SUM_X]     = FIXED_W'($signed(sum_x));
    sources[SRC_SUM_Y]     = FIXED_W'($signed(sum_y));
    sources[SRC_SUU]       = FIXED_W'($signed(suu));
    sources[SRC_SVV]       = FIXED_W'($signed(svv));
    sources[SRC_SUV]       = FIXED_W'($signed(suv));
    sources[SRC_SUW]       = FIXED_W'($signed(suw));
    sources[SRC_SVW]       = FIXED_W'($signed(svw));
    sources[SRC_RADIUS_REF] = FIXED_W'(radius_ref);
    sources[SRC_SUM_R]     = FIXED_W'($signed(sum_r));
    sources[SRC_SUM_R2]    = FIXED_W'(sum_r2);
    for (int level = 0; level < LEVELS; level++) begin
      sources[SRC_CROSS_NUM+level] = FIXED_W'($signed(cross_num[level]));
      sources[SRC_CROSS_DEN+level] = FIXED_W'($signed(cross_den[level]));
      sources[SRC_CROSS_T+level]   = FIXED_W'(cross_t[level]);
    end
    sources[SRC_FIRST]     = FIXED_W'($signed(held.first_freq));
    sources[SRC_STEP]      = FIXED_W'($signed(job.desc.step));
    sources[SRC_STEP_ABS]  = job.desc.step[FREQ_W-1] ? -FIXED_W'($signed(job.desc.step))
                                                      : FIXED_W'(job.desc.step);
    sources[SRC_LO]        = FIXED_W'(job.cfg.lo_freq[30:0]);
    sources[SRC_SIDEBAND]  = lower ? '1 : FIXED_W'(1);
    sources[SRC_K_BASE]    = reversed ? FIXED_W'(held.points) - FIXED_W'(1) : '0;
    sources[SRC_K_SIGN]    = reversed ? '1 : FIXED_W'(1);
    sources[SRC_VECTOR_G]  = VECTOR_GAIN_INV;
    sources[SRC_ROTATE_G]  = ROTATE_GAIN_INV;
  end

  lr_fit_seq u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .start           (seq_start),
      .start_pc        (seq_pc),
      .done            (seq_done),
      .sources         (sources),
      .scale_exp       (scale_exp),
      .theta_ref       (theta_ref),
      .borrow          (borrow),
      .borrow_x        (borrow_x),
      .borrow_y        (borrow_y),
      .vector_magnitude(vector_magnitude),
      .vector_angle    (vector_angle),
      .fixed           (fixed),
      .flags           (flags),
      .theta_res       (theta_res)
  );

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (drop) begin
      state        <= S_IDLE;
      seq_start    <= 1'b0;
      fitted       <= 1'b0;
      degenerate   <= 1'b0;
      report_count <= '0;
      window_done  <= 1'b0;
      result_valid <= 1'b0;
    end else begin
      seq_start    <= 1'b0;
      window_done  <= 1'b0;
      result_valid <= 1'b0;
      case (state)
        S_IDLE: begin
          if (accept) begin
            held         <= window;
            fitted       <= 1'b0;
            degenerate   <= 1'b0;
            report_count <= '0;
            state        <= window.flagged ? S_REPORT : S_MEAN_START;
          end
        end
        S_MEAN_START:   state <= S_MEAN;
        S_MEAN: begin
          if (pass_over) begin
            state     <= S_MEAN_MATH;
            seq_start <= 1'b1;
            seq_pc    <= SEG_MEAN;
          end
        end
        S_MEAN_MATH: begin
          if (seq_done) begin
            state <= S_MOMENT_START;
          end
        end
        S_MOMENT_START: state <= S_MOMENT;
        S_MOMENT: begin
          if (pass_over) begin
            state     <= S_CENTRE_MATH;
            seq_start <= 1'b1;
            seq_pc    <= SEG_CENTRE;
          end
        end
        S_CENTRE_MATH: begin
          if (seq_done) begin
            degenerate <= flags[FL_DET_SMALL];
            state      <= flags[FL_DET_SMALL] ? S_REPORT : S_ENDS_START;
          end
        end
        S_ENDS_START:   state <= S_ENDS;
        S_ENDS: begin
          if (pass_over) begin
            state <= S_ANGLE_START;
          end
        end
        S_ANGLE_START:  state <= S_ANGLE;
        S_ANGLE: begin
          if (pass_over) begin
            state     <= S_CLOSE_MATH;
            seq_start <= 1'b1;
            seq_pc    <= SEG_CLOSE;
          end
        end
        S_CLOSE_MATH: begin
          if (seq_done) begin
            fitted <= 1'b1;
            state  <= S_REPORT;
          end
        end
        default: begin
          report_count <= report_count + 3'd1;
          if (report_count == 3'(REPORT_WAIT)) begin
            result_valid <= 1'b1;
            window_done  <= 1'b1;
            state        <= S_IDLE;
          end
        end
      endcase
    end
  end

  // RESULT
  lr_fit_report u_report (
      .clk           (clk),
      .capture       (state == S_REPORT && report_count == 3'(REPORT_WAIT)),
      .window        (held.window),
      .points        (held.points),
      .scale         (held.scale),
      .flagged       (held.flagged),
      .first_freq    (held.first_freq),
      .degenerate    (degenerate),
      .fitted        (fitted),
      .step          (job.desc.step),
      .lo_units      (job.cfg.lo_freq[30:0]),
      .residual_limit(job.cfg.fit_residual_limit),
      .fixed         (fixed),
      .flags         (flags),
      .cross_count   (cross_count),
      .theta_res     (theta_res),
      .result        (result)
  );

endmodule
