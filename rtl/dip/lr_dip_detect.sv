// Per-slot dip detection on the derivative stream, with candidate output.
module lr_dip_detect
  import lr_pkg::*;
  import lr_dip_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    windows_on,  // re-search windows until the job ends
           lr_job_if.unit           job,
           lr_stream_if.sink        in,
           lr_stream_if.source      cands,
    output logic                    chain_done
);

  localparam int unsigned SLOT_BITS = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam int unsigned HIST = DECISION_LAG;  // magnitudes kept per slot
  localparam int unsigned HIST_IDX_W = $clog2(HIST);
  localparam int unsigned COUNT_W = HIST_COUNT_W;
  localparam int unsigned DECISION_DEPTH = 4;
  localparam int unsigned DECISION_COUNT_W = $clog2(DECISION_DEPTH + 1);
  localparam logic [MAG_W-1:0] ONE_MAG = 1;

  // Flags that make a candidate's window unreliable
  localparam point_flags_t BAD_FLAGS = '{
      adc_over: 1'b1,
      dac_clip: 1'b1,
      gap: 1'b1,
      unlock: 1'b1,
      clamp: 1'b1,
      retried: 1'b0,
      flagged: 1'b1,
      reserved: 1'b0
  };

  logic flush;
  assign flush = job.halt;

  // PIPELINE ADVANCE
  // The point pipeline moves as one and waits while the decision queue lacks
  // room for the two decisions a slot's last point can make. The enable is
  // registered from the queue's next count, so it always equals the compare
  // of the count. Each group of stages has its own copy, because one register
  // cannot reach all their enables in time, and synthesis keeps them apart.
  localparam int unsigned ADVANCE_COPIES = 9;
  localparam int unsigned AT_A = 0;  // stage A and the pacer
  localparam int unsigned AT_B = 1;
  localparam int unsigned AT_C = 2;
  localparam int unsigned AT_S = 3;
  localparam int unsigned AT_D = 4;
  localparam int unsigned AT_E = 5;
  localparam int unsigned AT_STATE = 6;  // slot state and history counts
  localparam int unsigned AT_HISTORY = 7;
  localparam int unsigned AT_F = 8;  // stage F, queue and end of sweep

  logic [DECISION_COUNT_W-1:0] queue_count;
  logic [DECISION_COUNT_W-1:0] queue_count_next;
  logic [  ADVANCE_COPIES-1:0] advance;
  logic                        accept;
  logic [       SLOT_BITS-1:0] in_slot;
  logic                        slot_in_flight;

  (* keep = "true" *)
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      advance <= '1;
    end else begin
      advance <= {ADVANCE_COPIES{queue_count_next <= DECISION_COUNT_W'(DECISION_DEPTH - 2)}};
    end
  end

  assign in_slot = in.data.slot[SLOT_BITS-1:0];

  lr_pacer #(
      .NUM_SLOTS(NUM_SLOTS),
      .SPACING  (MIN_STEP_CYCLES)
  ) u_pacer (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .in_valid  (in.valid),
      .in_slot   (in_slot),
      .sink_ready(advance[AT_A] && job.active && !slot_in_flight),
      .in_ready  (in.ready),
      .accept    (accept)
  );

  // SLOT STATE AND HISTORY
  slot_state_t  [NUM_SLOTS-1:0]                         state;
  logic         [NUM_SLOTS-1:0][   HIST-1:0][MAG_W-1:0] history;  // index 0 is the newest
  logic         [NUM_SLOTS-1:0][   HIST-1:0]            history_bad;
  logic         [NUM_SLOTS-1:0][COUNT_W-1:0]            history_count;

  // STAGE A INPUT
  logic                                                 a_valid;
  deriv_point_t                                         a_point;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      a_valid <= 1'b0;
    end else if (advance[AT_A]) begin
      a_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (advance[AT_A]) begin
      a_point <= in.data;
    end
  end

  // STAGE B SLOT READ
  logic                                    b_valid;
  deriv_point_t                            b_point;
  slot_state_t                             b_state;
  logic         [     HIST-1:0][MAG_W-1:0] b_history;
  logic                                    b_history_bad;
  logic         [  COUNT_W-1:0]            b_count;
  logic         [SLOT_BITS-1:0]            a_slot;

  assign a_slot = a_point.slot[SLOT_BITS-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      b_valid <= 1'b0;
    end else if (advance[AT_B]) begin
      b_valid <= a_valid;
    end
  end

  // Entries older than the slot's data read as zero, so they never win the
  // maximum and never sit nearer the crossing than a real point.
  always_ff @(posedge clk) begin
    if (advance[AT_B]) begin
      b_point       <= a_point;
      b_state       <= state[a_slot];
      b_count       <= history_count[a_slot];
      b_history_bad <= 1'b0;
      for (int index = 0; index < HIST; index++) begin
        if (COUNT_W'(index) < history_count[a_slot]) begin
          b_history[index] <= history[a_slot][index];
          if (history_bad[a_slot][index]) begin
            b_history_bad <= 1'b1;
          end
        end else begin
          b_history[index] <= '0;
        end
      end
    end
  end

  // STAGE C CROSSING AND WINDOW UPDATE
  logic signed [DERIV_W-1:0]            b_deriv;
  logic        [  MAG_W-1:0]            b_mag;
  logic        [  MAG_W-1:0]            b_prev_mag;
  logic                                 b_bad;
  logic                                 b_cross;
  logic        [COUNT_W-1:0]            b_lag;
  logic                                 b_hits_level;

  assign b_deriv = b_point.deriv;
  assign b_mag = b_point.mag;
  assign b_prev_mag = b_history[0];
  assign b_bad = |(b_point.flags & BAD_FLAGS);
  assign b_cross = b_state.armed && (b_count != '0) && b_state.deriv_prev[DERIV_W-1] &&
      !b_deriv[DERIV_W-1];
  assign b_lag = b_state.lag + 1'b1;
  assign b_hits_level = !b_state.right_found && (b_mag >= b_state.level);

  function automatic logic [MAG_W-1:0] larger(logic [MAG_W-1:0] first, logic [MAG_W-1:0] second);
    return (second > first) ? second : first;
  endfunction

  // Entries below the dip's minimum, compared with both of its candidates
  // at once rather than with the minimum itself. The entries nearest the
  // crossing never stop the shoulder, because noise often puts the lowest
  // point one or two steps away from the derivative's crossing.
  logic [HIST-1:0] b_deeper;

  always_comb begin
    for (int index = 0; index < HIST; index++) begin
      b_deeper[index] = (index >= NEAR_POINTS) && (b_history[index] < b_mag) &&
          (b_history[index] < b_prev_mag);
    end
  end

  // THRESHOLD COPIES
  // The multiples and the mode hold still for the whole job. The copies keep
  // the configuration register's fan-out off the product stages.
  logic              thresh_noise;
  logic [THRESH_MULT_W-1:0] hyst_mult;
  logic [THRESH_MULT_W-1:0] prom_mult;

  always_ff @(posedge clk) begin
    thresh_noise <= job.cfg.thresh_mode;
    hyst_mult    <= job.cfg.hyst_mult;
    prom_mult    <= job.cfg.prom_mult;
  end

  // Nibble products of the level and each multiple
  logic [MAG_W-1:0] b_noise_level;

  assign b_noise_level = b_state.noise_total[NOISE_W-1:NOISE_SHIFT];

  logic                                  c_valid;
  deriv_point_t                          c_point;
  slot_state_t                           c_state;  // old crossing with this point added
  logic         [   HIST-1:0][MAG_W-1:0] c_history;
  logic                                  c_history_bad;
  logic         [COUNT_W-1:0]            c_count;
  logic                                  c_bad;
  logic                                  c_cross;
  logic                                  c_start;
  logic                                  c_arm_allowed;
  logic         [    MAG_W:0]            c_outer;  // m[n] + m[n-2]
  logic         [    MAG_W:0]            c_middle;  // 2 m[n-1]
  logic         [  MAG_W-1:0]            c_noise_limit;  // four times the level
  logic                                  c_noise_update;
  logic                                  c_noise_unlimited;
  logic         [          2:0]          c_noise_weight;
  logic                                  c_decide_old;
  logic         [  MAG_W-1:0]            c_min;
  logic         [     HIST-1:0]          c_deeper;
  logic         [          3:0][NIBBLE_PRODUCT_W-1:0] c_hyst_nibble;
  logic         [          3:0][NIBBLE_PRODUCT_W-1:0] c_prom_nibble;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      c_valid <= 1'b0;
    end else if (advance[AT_C]) begin
      c_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance[AT_C]) begin
      c_point <= b_point;
      c_history <= b_history;
      c_history_bad <= b_history_bad;
      c_count <= b_count;
      c_bad <= b_bad;
      c_cross <= b_cross;
      c_start <= (b_count == '0) && !b_point.last;
      c_outer <= {1'b0, b_mag} + {1'b0, b_history[1]};
      c_middle <= {b_prev_mag, 1'b0};
      c_noise_update <= b_count >= COUNT_W'(2);
      c_noise_limit <= (b_state.noise_total[NOISE_W-1:MAG_W+NOISE_CLIP_SHIFT] != '0) ? '1 :
          b_state.noise_total[MAG_W+NOISE_CLIP_SHIFT-1:NOISE_CLIP_SHIFT];
      c_noise_unlimited <= b_state.noise_count < NOISE_COUNT_W'(NOISE_LIMIT_AFTER);
      c_noise_weight <= noise_weight(b_state.noise_count);
      c_arm_allowed <= !thresh_noise || (b_state.noise_count >= NOISE_COUNT_W'(NOISE_READY));
      c_decide_old  <= b_state.open && ((b_lag == COUNT_W'(DECISION_LAG)) || b_cross || b_point.last);
      c_min <= (b_count != '0 && b_prev_mag < b_mag) ? b_prev_mag : b_mag;
      c_deeper <= b_deeper;
      for (int nibble = 0; nibble < 4; nibble++) begin
        c_hyst_nibble[nibble] <= b_noise_level * hyst_mult[4*nibble+:4];
        c_prom_nibble[nibble] <= b_noise_level * prom_mult[4*nibble+:4];
      end

      c_state <= b_state;
      if (!b_state.right_stop) begin
        if (b_mag < b_state.min_mag && b_state.lag >= COUNT_W'(NEAR_POINTS)) begin
          c_state.right_stop <= 1'b1;
        end else if (b_mag > b_state.right_max) begin
          c_state.right_max <= b_mag;
        end
      end
      c_state.unreliable <= b_state.unreliable || b_bad;
      c_state.lag <= b_lag;
      if (b_hits_level) begin
        c_state.right_found <= 1'b1;
        c_state.right_r     <= b_state.lag;
        c_state.right_num   <= b_state.level - b_prev_mag;
        c_state.right_den   <= b_mag - b_prev_mag;
      end else if (!b_state.right_found) begin
        c_state.right_r   <= b_lag;
        c_state.right_num <= '0;
        c_state.right_den <= ONE_MAG;
      end
      // An edge candidate is one whose window was cut by the start or the end of the data.
      c_state.short_left <= b_state.short_left ||
          (b_point.last && !b_cross && b_lag != COUNT_W'(DECISION_LAG));
    end
  end

  // STAGE S SHOULDER MASK
  // Entries from the newest one below the minimum backwards are masked to
  // zero, which never wins the maximum. A prefix OR marks them.
  logic [HIST-1:0]            c_masked_out;
  logic [HIST-1:0][MAG_W-1:0] c_shoulder;
  logic [  15:0][MAG_W-1:0] c_max16;
  logic [   7:0][MAG_W-1:0] c_max8;
  logic [   3:0][MAG_W-1:0] c_group_max;

  always_comb begin
    c_masked_out = c_deeper;
    for (int span = 1; span < HIST; span = span * 2) begin
      c_masked_out = c_masked_out | (c_masked_out << span);
    end
    for (int index = 0; index < HIST; index++) begin
      c_shoulder[index] = c_masked_out[index] ? '0 : c_history[index];
    end

    // Balanced tree, three levels here and two in stage D
    for (int index = 0; index < 16; index++) begin
      c_max16[index] = larger(c_shoulder[2*index], c_shoulder[2*index+1]);
    end
    for (int index = 0; index < 8; index++) begin
      c_max8[index] = larger(c_max16[2*index], c_max16[2*index+1]);
    end
    for (int index = 0; index < 4; index++) begin
      c_group_max[index] = larger(c_max8[2*index], c_max8[2*index+1]);
    end
  end

  logic                                  s_valid;
  deriv_point_t                          s_point;
  slot_state_t                           s_state;
  logic         [   HIST-1:0][MAG_W-1:0] s_history;
  logic                                  s_history_bad;
  logic         [COUNT_W-1:0]            s_count;
  logic                                  s_bad;
  logic                                  s_cross;
  logic                                  s_start;
  logic                                  s_arm_allowed;
  logic signed  [  MAG_W+1:0]            s_second;  // m[n] - 2 m[n-1] + m[n-2]
  logic signed  [  MAG_W+1:0]            s_second_negated;
  logic         [  MAG_W-1:0]            s_noise_limit;
  logic                                  s_noise_update;
  logic                                  s_noise_unlimited;
  logic         [        2:0]            s_noise_weight;
  logic                                  s_decide_old;
  logic         [  MAG_W-1:0]            s_min;
  logic         [        3:0][MAG_W-1:0] s_group_max;
  logic         [        1:0][PAIR_PRODUCT_W-1:0] s_hyst_pair;
  logic         [        1:0][PAIR_PRODUCT_W-1:0] s_prom_pair;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s_valid <= 1'b0;
    end else if (advance[AT_S]) begin
      s_valid <= c_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance[AT_S]) begin
      s_point           <= c_point;
      s_state           <= c_state;
      s_history         <= c_history;
      s_history_bad     <= c_history_bad;
      s_count           <= c_count;
      s_bad             <= c_bad;
      s_cross           <= c_cross;
      s_start           <= c_start;
      s_arm_allowed     <= c_arm_allowed;
      s_second          <= $signed({1'b0, c_outer}) - $signed({1'b0, c_middle});
      s_second_negated  <= $signed({1'b0, c_middle}) - $signed({1'b0, c_outer});
      s_noise_limit     <= c_noise_limit;
      s_noise_update    <= c_noise_update;
      s_noise_unlimited <= c_noise_unlimited;
      s_noise_weight    <= c_noise_weight;
      s_decide_old      <= c_decide_old;
      s_min             <= c_min;
      s_group_max       <= c_group_max;
      for (int pair = 0; pair < 2; pair++) begin
        s_hyst_pair[pair] <= PAIR_PRODUCT_W'(c_hyst_nibble[2*pair]) +
            (PAIR_PRODUCT_W'(c_hyst_nibble[2*pair+1]) << 4);
        s_prom_pair[pair] <= PAIR_PRODUCT_W'(c_prom_nibble[2*pair]) +
            (PAIR_PRODUCT_W'(c_prom_nibble[2*pair+1]) << 4);
      end
    end
  end

  // STAGE D LEFT SHOULDER AND LEVEL
  logic [MAG_W-1:0] s_left_max;

  assign s_left_max = larger(
      larger(s_group_max[0], s_group_max[1]), larger(s_group_max[2], s_group_max[3])
  );

  logic                                  d_valid;
  deriv_point_t                          d_point;
  slot_state_t                           d_state;
  logic         [   HIST-1:0][MAG_W-1:0] d_history;
  logic                                  d_history_bad;
  logic         [COUNT_W-1:0]            d_count;
  logic                                  d_bad;
  logic                                  d_cross;
  logic                                  d_start;
  logic                                  d_arm_allowed;
  logic         [  MAG_W-1:0]            d_second;  // |m[n] - 2 m[n-1] + m[n-2]|, saturated
  logic                                  d_noise_take;
  logic         [        2:0]            d_noise_weight;
  logic         [THRESH_PRODUCT_W-1:0]   d_hyst_product;
  logic         [THRESH_PRODUCT_W-1:0]   d_prom_product;
  logic                                  d_decide_old;
  logic         [  MAG_W-1:0]            d_min;
  logic         [  MAG_W-1:0]            d_left_max;
  logic         [  MAG_W-1:0]            d_level;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      d_valid <= 1'b0;
    end else if (advance[AT_D]) begin
      d_valid <= s_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance[AT_D]) begin
      d_point        <= s_point;
      d_state        <= s_state;
      d_history      <= s_history;
      d_history_bad  <= s_history_bad;
      d_count        <= s_count;
      d_bad          <= s_bad;
      d_cross        <= s_cross;
      d_start        <= s_start;
      d_arm_allowed  <= s_arm_allowed;
      d_second       <= second_size(s_second, s_second_negated);
      d_noise_take   <= s_noise_update &&
          (s_noise_unlimited || second_size(s_second, s_second_negated) <= s_noise_limit);
      d_noise_weight <= s_noise_weight;
      d_hyst_product <= THRESH_PRODUCT_W'(s_hyst_pair[0]) +
          (THRESH_PRODUCT_W'(s_hyst_pair[1]) << 8);
      d_prom_product <= THRESH_PRODUCT_W'(s_prom_pair[0]) +
          (THRESH_PRODUCT_W'(s_prom_pair[1]) << 8);
      d_decide_old   <= s_decide_old;
      d_min          <= s_min;
      d_left_max     <= s_left_max;
      d_level        <= MAG_W'(({1'b0, s_left_max} + {1'b0, s_min}) >> 1);
    end
  end


  // STAGE E LEFT EDGE SEARCH
  // The newest history entry at or above the level marks the left edge. The
  // lowest set bit is isolated by a carry chain, not found by a priority loop.
  logic [      HIST-1:0] d_above;
  logic [      HIST-1:0] d_edge_onehot;
  logic [HIST_IDX_W-1:0] d_edge_index;

  always_comb begin
    for (int index = 0; index < HIST; index++) begin
      d_above[index] = d_history[index] >= d_level;
    end
    d_edge_onehot = d_above & (~d_above + 1'b1);
    d_edge_index  = '0;
    for (int index = 0; index < HIST; index++) begin
      if (d_edge_onehot[index]) begin
        d_edge_index = d_edge_index | HIST_IDX_W'(index);
      end
    end
  end

  logic                                     e_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  deriv_point_t                             e_point;  // its flags are used up in stage C
  /* verilator lint_on UNUSEDSIGNAL */
  slot_state_t                              e_state;
  logic         [      HIST-1:0][MAG_W-1:0] e_history;
  logic                                     e_history_bad;
  logic         [   COUNT_W-1:0]            e_count;
  logic                                     e_bad;
  logic                                     e_cross;
  logic                                     e_start;
  logic                                     e_arm_allowed;
  logic signed  [NOISE_STEP_W-1:0]          e_noise_step;  // (64 a - T) / 2^s, rounded down
  logic                                     e_noise_take;
  logic         [     MAG_W-1:0]            e_hysteresis;
  logic         [     MAG_W-1:0]            e_prominence;
  logic                                     e_decide_old;
  logic         [     MAG_W-1:0]            e_min;
  logic         [     MAG_W-1:0]            e_left_max;
  logic         [     MAG_W-1:0]            e_level;
  logic         [HIST_IDX_W-1:0]            e_edge_index;
  logic         [      HIST-1:0]            e_edge_onehot;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      e_valid <= 1'b0;
    end else if (advance[AT_E]) begin
      e_valid <= d_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance[AT_E]) begin
      e_point        <= d_point;
      e_state        <= d_state;
      e_history      <= d_history;
      e_history_bad  <= d_history_bad;
      e_count        <= d_count;
      e_bad          <= d_bad;
      e_cross        <= d_cross;
      e_start        <= d_start;
      e_arm_allowed  <= d_arm_allowed;
      e_noise_step   <= ($signed({1'b0, d_second, NOISE_SHIFT'(0)}) -
          $signed({1'b0, d_state.noise_total})) >>> d_noise_weight;
      e_noise_take   <= d_noise_take;
      e_hysteresis   <= thresh_noise ? scaled_threshold(d_hyst_product) : job.cfg.hysteresis;
      e_prominence   <= thresh_noise ? scaled_threshold(d_prom_product) : job.cfg.prominence;
      e_decide_old   <= d_decide_old;
      e_min          <= d_min;
      e_left_max     <= d_left_max;
      e_level        <= d_level;
      e_edge_index   <= d_edge_index;
      e_edge_onehot  <= d_edge_onehot;
    end
  end

  logic [FREQ_W-1:0] step_word;

  always_ff @(posedge clk) begin
    step_word <= job.desc.step;
  end

  // SLOT HAZARD
  // A stall stretches the pipeline in cycles but not in stages, so the pacer
  // alone cannot keep two points of one slot apart between read and write.
  assign slot_in_flight = (a_valid && a_point.slot[SLOT_BITS-1:0] == in_slot) ||
      (b_valid && b_point.slot[SLOT_BITS-1:0] == in_slot) ||
      (c_valid && c_point.slot[SLOT_BITS-1:0] == in_slot) ||
      (s_valid && s_point.slot[SLOT_BITS-1:0] == in_slot) ||
      (d_valid && d_point.slot[SLOT_BITS-1:0] == in_slot) ||
      (e_valid && e_point.slot[SLOT_BITS-1:0] == in_slot);

  // STAGE F NEW CROSSING AND SLOT WRITE
  logic        [    MAG_W-1:0] e_above_mag;
  logic        [    MAG_W-1:0] e_below_mag;
  logic        [    MAG_W-1:0] e_mag;
  logic        [    MAG_W-1:0] e_prev_mag;
  logic        [SLOT_BITS-1:0] e_slot;
  slot_state_t                 opened;
  slot_state_t                 started;
  slot_state_t                 next_state;
  logic                        e_below_arm;
  decision_t                   old_decision;
  decision_t                   new_decision;

  assign e_mag      = e_point.mag;
  assign e_prev_mag = e_history[0];
  assign e_slot     = e_point.slot[SLOT_BITS-1:0];
  logic [HIST-1:0][MAG_W-1:0] e_below_row;  // the point after each history entry
  assign e_below_row = {e_history[HIST-2:0], e_mag};
  assign e_below_arm = e_arm_allowed && ($signed(
      {e_point.deriv[DERIV_W-1], e_point.deriv}
  ) < -$signed(
      {1'b0, e_hysteresis}
  ));

  always_comb begin
    e_above_mag = '0;
    e_below_mag = '0;
    for (int index = 0; index < HIST; index++) begin
      if (e_edge_onehot[index]) begin
        e_above_mag = e_above_mag | e_history[index];
        e_below_mag = e_below_mag | e_below_row[index];
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    opened              = e_state;
    opened.open         = 1'b1;
    opened.cross_freq   = e_point.freq - step_word;
    opened.cross_step   = e_point.step - 1'b1;
    opened.deriv_left   = e_state.deriv_prev;
    opened.deriv_right  = e_point.deriv;
    opened.min_mag      = e_min;
    opened.left_max     = e_left_max;
    opened.right_max    = e_mag;
    opened.right_stop   = 1'b0;
    opened.level        = e_level;
    opened.left_k       = COUNT_W'(e_edge_index) + 1'b1;
    opened.left_num     = e_above_mag - e_level;
    opened.left_den     = (e_above_mag > e_below_mag) ? e_above_mag - e_below_mag : '0;
    opened.right_found  = e_mag >= e_level;
    opened.right_r      = (e_mag >= e_level) ? '0 : COUNT_W'(1);
    opened.right_num    = (e_mag >= e_level && e_level > e_prev_mag) ? e_level - e_prev_mag : '0;
    opened.right_den    = (e_mag >= e_level && e_mag > e_prev_mag) ? e_mag - e_prev_mag : ONE_MAG;
    opened.lag          = COUNT_W'(1);
    opened.unreliable   = e_history_bad || e_bad;
    opened.short_left   = (e_count != COUNT_W'(HIST)) || e_point.last;
    opened.start        = 1'b0;

    // A start window has no left shoulder and no crossing. Its right
    // shoulder stands for both, and width and fraction are reported as 0.
    started             = e_state;
    started.open        = 1'b1;
    started.cross_freq  = e_point.freq - step_word;
    started.cross_step  = e_point.step - 1'b1;
    started.deriv_left  = '0;
    started.deriv_right = DERIV_W'(1);
    started.min_mag     = e_mag;
    started.left_max    = '0;
    started.right_max   = e_mag;
    started.right_stop  = 1'b0;
    started.level       = '0;
    started.left_k      = COUNT_W'(1);
    started.left_num    = '0;
    started.left_den    = ONE_MAG;
    started.right_found = 1'b1;
    started.right_r     = '0;
    started.right_num   = '0;
    started.right_den   = ONE_MAG;
    started.lag         = COUNT_W'(1);
    started.unreliable  = e_bad;
    started.short_left  = 1'b1;
    started.start       = 1'b1;

    old_decision        = make_decision(e_state, e_point.slot, e_point.stitch);
    new_decision        = make_decision(opened, e_point.slot, e_point.stitch);

    if (e_cross) begin
      next_state = opened;
    end else if (e_start) begin
      next_state = started;
    end else begin
      next_state = e_state;
    end
    if (e_decide_old && !e_cross) begin
      next_state.open = 1'b0;
    end
    next_state.armed      = !e_cross && (e_state.armed || e_below_arm) && !e_point.last;
    next_state.deriv_prev = e_point.deriv;

    // Noise level
    if (e_noise_take) begin
      next_state.noise_total = NOISE_W'($signed({1'b0, e_state.noise_total}) + e_noise_step);
      if (e_state.noise_count != NOISE_COUNT_W'(NOISE_FULL)) begin
        next_state.noise_count = e_state.noise_count + 1'b1;
      end
    end

    if (e_point.last) begin
      next_state.open        = 1'b0;
      next_state.noise_total = '0;
      next_state.noise_count = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || job.start) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        state[slot].armed       <= 1'b0;
        state[slot].open        <= 1'b0;
        state[slot].noise_total <= '0;
        state[slot].noise_count <= '0;
      end
      history_count <= '0;
    end else if (advance[AT_STATE] && e_valid) begin
      state[e_slot] <= next_state;
      if (e_point.last) begin
        history_count[e_slot] <= '0;
      end else if (history_count[e_slot] != COUNT_W'(HIST)) begin
        history_count[e_slot] <= history_count[e_slot] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance[AT_HISTORY] && e_valid) begin
      history[e_slot]     <= {history[e_slot][HIST-2:0], e_mag};
      history_bad[e_slot] <= {history_bad[e_slot][HIST-2:0], e_bad};
    end
  end

  // COMB SUPPRESSION
  // In a stitched comb, a dip centred in the first 32 points of a sub-band
  // belongs to the stitch pass of the sub-band below. The own pass drops it,
  // and the stitch pass drops what lies further into the next sub-band.
  logic [SLOT_W:0] mask_count;
  logic [SLOT_W:0] positions;
  logic stitch_enable;
  logic [STEP_W-1:0] sub_band_points;

  always_comb begin
    mask_count = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      mask_count = mask_count + (SLOT_W + 1)'(job.desc.slot_mask[slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      positions <= '0;
    end else begin
      positions <= mask_count;
    end
  end

  assign stitch_enable   = (job.desc.kind == JOB_SEARCH) && job.desc.comb && (positions >= 2) &&
      !windows_on;
  assign sub_band_points = job.desc.points[STEP_W-1:0];

  // The step of a stitch point counts on from the end of its own sub-band
  // and wraps at 2^10, so the distance into the next sub-band is taken
  // modulo 2^10, with the upper half standing for points before its start.
  // A window is judged by the data it opened in, not by its deciding point.
  // In sub-bands of under 64+h points a window from the first 32 steps of a
  // slot's own data is decided by a stitch point, and must still be dropped.
  function automatic logic suppressed(logic [STEP_W-1:0] step);
    logic [STEP_W-1:0] into_next;
    logic              drop;
    into_next = step - sub_band_points;
    if (!stitch_enable) begin
      drop = 1'b0;
    end else if (e_point.stitch && !into_next[STEP_W-1]) begin
      drop = into_next >= STEP_W'(SUPPRESS_POINTS);
    end else begin
      drop = (e_point.slot_pos != '0) && (step < STEP_W'(SUPPRESS_POINTS));
    end
    return drop;
  endfunction

  logic      f_valid;
  logic      f_old;
  logic      f_new;
  logic      f_sweep_last;
  decision_t f_old_decision;
  decision_t f_new_decision;
  logic [MAG_W-1:0] f_prominence;
  logic      f_old_start;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      f_valid <= 1'b0;
    end else if (advance[AT_F]) begin
      f_valid <= e_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance[AT_F]) begin
      f_old          <= e_decide_old && !suppressed(e_state.cross_step);
      f_new          <= e_cross && e_point.last && !suppressed(opened.cross_step);
      f_sweep_last   <= e_point.sweep_last;
      f_old_decision <= old_decision;
      f_new_decision <= new_decision;
      f_prominence   <= e_prominence;
      f_old_start    <= e_state.start;
    end
  end

  // STAGE G PROMINENCE TEST
  // A start window has one shoulder only, so with noise thresholds it must
  // reach twice the threshold.
  logic         old_pass;
  logic         new_pass;
  logic [MAG_W:0] old_threshold;

  assign old_threshold = (f_old_start && thresh_noise) ? {f_prominence, 1'b0} : {1'b0, f_prominence};
  assign old_pass = f_valid && f_old && ({1'b0, prominence_of(
      f_old_decision.left_max, f_old_decision.right_max, f_old_decision.min_mag
  )} >= old_threshold);
  assign new_pass = f_valid && f_new && (prominence_of(
      f_new_decision.left_max, f_new_decision.right_max, f_new_decision.min_mag
  ) >= f_prominence);

  // DECISION QUEUE
  decision_t queue_head;
  logic      queue_valid;
  logic      queue_pop;

  lr_dip_queue #(
      .WIDTH($bits(decision_t)),
      .DEPTH(DECISION_DEPTH)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .push_first (advance[AT_F] && (old_pass || new_pass)),
      .first_data (old_pass ? f_old_decision : f_new_decision),
      .push_second(advance[AT_F] && old_pass && new_pass),
      .second_data(f_new_decision),
      .out_valid  (queue_valid),
      .out_ready  (queue_pop),
      .out_data   (queue_head),
      .count      (queue_count),
      .count_next (queue_count_next)
  );

  // CANDIDATE OUTPUT
  logic cand_busy;

  lr_dip_cand_out u_cand_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .in_valid     (queue_valid),
      .in_ready     (queue_pop),
      .decision     (queue_head),
      .cands        (cands),
      .busy         (cand_busy)
  );

  // END OF SWEEP
  logic end_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || job.start) begin
      end_seen   <= 1'b0;
      chain_done <= 1'b0;
    end else begin
      chain_done <= 1'b0;
      if (advance[AT_F] && f_valid && f_sweep_last) begin
        end_seen <= 1'b1;
      end else if (end_seen && !queue_valid && !cand_busy && !f_valid) begin
        end_seen   <= 1'b0;
        chain_done <= 1'b1;
      end
    end
  end

endmodule
