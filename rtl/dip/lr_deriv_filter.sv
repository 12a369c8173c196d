// Savitzky-Golay first derivative of every slot's magnitude sequence.
module lr_deriv_filter
  import lr_pkg::*;
  import lr_dip_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               windows_on,  // re-search windows until the job ends
          lr_job_if.unit      job,
          lr_stream_if.sink   in,
          lr_stream_if.source out
);

  localparam int unsigned SLOT_BITS = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam int unsigned HIST_DEPTH = 2 * MAX_HALF_TAPS;  // previous points of a slot
  localparam int unsigned DIFF_W = MAG_W + 1;
  localparam int unsigned PROD_W = DIFF_W + COEF_W;
  localparam int unsigned SUM_W = PROD_W + 3;
  localparam int unsigned OUT_DEPTH = 8;  // a power of two keeps the queue read in range
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned POINT_W = $bits(deriv_point_t);

  typedef struct packed {
    logic [MAG_W-1:0] mag;
    point_flags_t     flags;
  } tap_t;

  typedef struct packed {
    logic [MAG_W-1:0]  mag;
    point_flags_t      flags;
    logic [SLOT_W-1:0] slot;
    logic [SLOT_W-1:0] slot_pos;
    logic [STEP_W-1:0] step;
    logic [FREQ_W-1:0] freq;
    logic              last;
    logic              sweep_last;
    logic              stitch;
    logic              zero;        // end marker of a slot too short for one centre
    logic              first;       // first centre of the slot's data
  } meta_t;

  logic flush;
  assign flush = job.halt;

  // CONFIGURATION
  // The descriptor and configuration hold still for the whole job, and the
  // first point comes long after the start, so these settle over a few cycles.
  logic [3:0] half_taps;
  logic [FREQ_W-1:0] step_word;
  logic [FREQ_W-1:0] span_low;  // step times the two low bits of h
  logic [FREQ_W-1:0] half_span;  // frequency distance from centre to newest point
  logic signed [MAX_HALF_TAPS-1:0][COEF_W-1:0] coef;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_taps <= 4'd2;
      step_word <= '0;
      span_low  <= '0;
      half_span <= '0;
      coef      <= '0;
    end else begin
      half_taps <= (job.cfg.sg_half_taps < 4'd2) ? 4'd2 :
                   (job.cfg.sg_half_taps > 4'(MAX_HALF_TAPS)) ? 4'(MAX_HALF_TAPS) :
                   job.cfg.sg_half_taps;
      step_word <= job.desc.step;
      span_low <= (half_taps[0] ? step_word : '0) + (half_taps[1] ? (step_word << 1) : '0);
      half_span <= span_low + (half_taps[2] ? (step_word << 2) : '0);
      coef <= job.cfg.sg_coef;
    end
  end

  // COMB STITCHING
  // A comb search of two or more sub-bands continues each sub-band's filter
  // through the head window of the next one, so the live end of every
  // sub-band but the top one, and the live end of the sweep, move to the end
  // of the stitch pass. Re-search windows after the sweep are never stitched,
  // although each window ends with sweep_last.
  logic [SLOT_W:0] mask_count;
  logic [SLOT_W:0] positions;
  logic stitch_enable;
  logic [SLOT_W-1:0] top_pos;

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

  assign stitch_enable = (job.desc.kind == JOB_SEARCH) && job.desc.comb && (positions >= 2) &&
      !windows_on;
  assign top_pos = SLOT_W'(positions - 1'b1);

  norm_point_t live_data;
  filter_in_t live_raw;
  filter_in_t live_entry;
  filter_in_t stitch_entry;
  filter_in_t entry;
  logic stitch_active;
  logic stitch_valid;
  logic live_accept;

  assign live_data = in.data;

  always_comb begin
    live_raw.mag        = live_data.mag;
    live_raw.flags      = live_data.word.flags;
    live_raw.slot       = live_data.slot;
    live_raw.slot_pos   = live_data.slot_pos;
    live_raw.step       = live_data.step;
    live_raw.freq       = live_data.freq;
    live_raw.last       = live_data.last;
    live_raw.sweep_last = live_data.sweep_last;
    live_raw.stitch     = 1'b0;

    live_entry          = live_raw;
    if (stitch_enable) begin
      live_entry.last       = live_data.last && (live_data.slot_pos == top_pos);
      live_entry.sweep_last = 1'b0;
    end
  end

  assign entry = stitch_active ? stitch_entry : live_entry;

  // INPUT PACER AND CREDIT
  logic                   slot_ready;
  logic                   pacer_ready;
  logic                   accept;
  logic [  SLOT_BITS-1:0] in_slot;
  logic [OUT_COUNT_W-1:0] reserved;
  logic                   out_push;
  logic                   out_pop;
  logic                   emits;

  assign in_slot = entry.slot[SLOT_BITS-1:0];
  assign slot_ready = (reserved < OUT_COUNT_W'(OUT_DEPTH)) && job.active;
  assign in.ready = pacer_ready && !stitch_active;
  assign live_accept = accept && !stitch_active;

  lr_pacer #(
      .NUM_SLOTS(NUM_SLOTS),
      .SPACING  (MIN_STEP_CYCLES)
  ) u_pacer (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .in_valid  (stitch_active ? stitch_valid : in.valid),
      .in_slot   (in_slot),
      .sink_ready(slot_ready),
      .in_ready  (pacer_ready),
      .accept    (accept)
  );

  lr_deriv_stitch #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_stitch (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .start      (job.start),
      .enable     (stitch_enable),
      .top_pos    (top_pos),
      .points     (job.desc.points),
      .step_word  (job.desc.step),
      .live_accept(live_accept),
      .live_point (live_raw),
      .active     (stitch_active),
      .out_valid  (stitch_valid),
      .out_point  (stitch_entry),
      .out_accept (accept && stitch_active)
  );

  // Every emitted point holds one output queue entry from acceptance until it
  // leaves the queue, so the pipeline never needs to stall.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      reserved <= '0;
    end else begin
      reserved <= reserved + OUT_COUNT_W'(accept && emits) - OUT_COUNT_W'(out_pop);
    end
  end

  // SLOT HISTORY
  tap_t [NUM_SLOTS-1:0][HIST_DEPTH-1:0] history;
  logic [NUM_SLOTS-1:0][3:0] seen;  // points so far, saturating at 2h+1
  logic [3:0] window_points;

  assign window_points = half_taps << 1;
  assign emits = (seen[in_slot] >= window_points) || entry.last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || job.start) begin
      seen <= '0;
    end else if (accept) begin
      if (entry.last) begin
        seen[in_slot] <= '0;
      end else if (seen[in_slot] <= window_points) begin
        seen[in_slot] <= seen[in_slot] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      history[in_slot] <= {history[in_slot][HIST_DEPTH-2:0], tap_t'{entry.mag, entry.flags}};
    end
  end

  // STAGE 1 TAP CAPTURE
  logic                        s1_valid;
  tap_t       [HIST_DEPTH-1:0] s1_taps;
  filter_in_t                  s1_point;
  logic                        s1_zero;
  logic                        s1_first;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= accept && emits;
    end
  end

  always_ff @(posedge clk) begin
    s1_taps  <= history[in_slot];
    s1_point <= entry;
    s1_zero  <= seen[in_slot] < window_points;
    s1_first <= seen[in_slot] == window_points;
  end

  // STAGE 2 TAP SELECT
  // Tap j of the window is the point j places before the newest one, so the
  // centre is tap h and m[n+k], m[n-k] are taps h-k and h+k.
  logic [HIST_DEPTH:0][MAG_W-1:0] window_row;

  always_comb begin
    window_row[0] = s1_point.mag;
    for (int j = 1; j <= HIST_DEPTH; j++) begin
      window_row[j] = s1_taps[j-1].mag;
    end
  end

  // The half width is held in one-hot form, so the tap selection is an
  // AND-OR. Its select lines fan out to every tap, so the subtraction waits
  // for the next stage.
  logic [MAX_HALF_TAPS:0] width_select;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      width_select <= '0;
    end else begin
      for (int unsigned h = 0; h <= MAX_HALF_TAPS; h++) begin
        width_select[h] <= (half_taps == 4'(h));
      end
    end
  end

  tap_t             centre;
  logic [MAG_W-1:0] later  [MAX_HALF_TAPS];  // m[n+k]
  logic [MAG_W-1:0] earlier[MAX_HALF_TAPS];  // m[n-k]

  always_comb begin
    centre = '0;
    for (int unsigned k = 1; k <= MAX_HALF_TAPS; k++) begin
      later[k-1]   = '0;
      earlier[k-1] = '0;
    end
    for (int unsigned h = 2; h <= MAX_HALF_TAPS; h++) begin
      if (width_select[h]) begin
        centre = centre | s1_taps[h-1];
        for (int unsigned k = 1; k <= h; k++) begin
          later[k-1]   = later[k-1] | window_row[h-k];
          earlier[k-1] = earlier[k-1] | window_row[h+k];
        end
      end
    end
  end

  logic              s2_valid;
  logic  [MAG_W-1:0] s2_later  [MAX_HALF_TAPS];
  logic  [MAG_W-1:0] s2_earlier[MAX_HALF_TAPS];
  meta_t             s2_meta;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_later           <= later;
    s2_earlier         <= earlier;
    s2_meta.mag        <= s1_zero ? s1_point.mag : centre.mag;
    s2_meta.flags      <= s1_zero ? s1_point.flags : centre.flags;
    s2_meta.slot       <= s1_point.slot;
    s2_meta.slot_pos   <= s1_point.slot_pos;
    s2_meta.step       <= s1_zero ? s1_point.step : s1_point.step - STEP_W'(half_taps);
    s2_meta.freq       <= s1_zero ? s1_point.freq : s1_point.freq - half_span;
    s2_meta.last       <= s1_point.last;
    s2_meta.sweep_last <= s1_point.sweep_last;
    s2_meta.stitch     <= s1_point.stitch;
    s2_meta.zero       <= s1_zero;
    s2_meta.first      <= s1_first;
  end

  // HEAD MINIMUM
  // The first centre of a slot also reports the smallest magnitude of points
  // 0 to h, which no centre covers, so the detector can see a dip there. The
  // taps outside that range read as all ones, and the minimum takes one tree
  // level per stage up to stage 5.
  localparam int unsigned HEAD_TAPS = 16;
  localparam logic [MAG_W-1:0] NO_MAG = '1;

  logic [HIST_DEPTH:0] head_select;  // window rows h to 2h

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_select <= '0;
    end else begin
      for (int unsigned row = 0; row <= HIST_DEPTH; row++) begin
        head_select[row] <= (4'(row) >= half_taps) && (4'(row) <= window_points);
      end
    end
  end

  function automatic logic [MAG_W-1:0] smaller(logic [MAG_W-1:0] first, logic [MAG_W-1:0] second);
    return (second < first) ? second : first;
  endfunction

  logic [HEAD_TAPS-1:0][MAG_W-1:0] head_row;
  logic [HEAD_TAPS/2-1:0][MAG_W-1:0] head_min8;
  logic [HEAD_TAPS/2-1:0][MAG_W-1:0] s2_head_min8;
  logic [HEAD_TAPS/4-1:0][MAG_W-1:0] s3_head_min4;
  logic [HEAD_TAPS/8-1:0][MAG_W-1:0] s4_head_min2;
  logic [MAG_W-1:0] s5_head_min;
  logic [MAG_W-1:0] s6_head_min;

  always_comb begin
    head_row = {HEAD_TAPS{NO_MAG}};
    for (int row = 0; row <= HIST_DEPTH; row++) begin
      if (head_select[row]) begin
        head_row[row] = window_row[row];
      end
    end
    for (int pair = 0; pair < HEAD_TAPS / 2; pair++) begin
      head_min8[pair] = smaller(head_row[2*pair], head_row[2*pair+1]);
    end
  end

  always_ff @(posedge clk) begin
    s2_head_min8 <= head_min8;
    for (int index = 0; index < HEAD_TAPS / 4; index++) begin
      s3_head_min4[index] <= smaller(s2_head_min8[2*index], s2_head_min8[2*index+1]);
    end
    for (int index = 0; index < HEAD_TAPS / 8; index++) begin
      s4_head_min2[index] <= smaller(s3_head_min4[2*index], s3_head_min4[2*index+1]);
    end
    s5_head_min <= smaller(s4_head_min2[0], s4_head_min2[1]);
    s6_head_min <= s5_head_min;
  end

  // STAGE 3 DIFFERENCES
  logic                     s3_valid;
  logic signed [DIFF_W-1:0] s3_diff  [MAX_HALF_TAPS];
  meta_t                    s3_meta;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < MAX_HALF_TAPS; k++) begin
      s3_diff[k] <= $signed({1'b0, s2_later[k]}) - $signed({1'b0, s2_earlier[k]});
    end
    s3_meta <= s2_meta;
  end

  // STAGES 4 TO 6 PRODUCTS
  // Each tap has its own multiplier, whose operand registers form stage 4,
  // its partial products stage 5 and their sum stage 6. The coefficients
  // hold still for the whole job, so their operand copies may lag them by a
  // cycle.
  logic                      s4_valid;
  meta_t                     s4_meta;
  logic                      s5_valid;
  meta_t                     s5_meta;
  logic                      s6_valid;
  logic signed [PROD_W-1:0]  s6_prod     [MAX_HALF_TAPS];
  meta_t                     s6_meta;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
      s6_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
      s5_valid <= s4_valid;
      s6_valid <= s5_valid;
    end
  end

  for (genvar k = 0; k < MAX_HALF_TAPS; k++) begin : g_tap
    lr_mul #(
        .A_W(DIFF_W),
        .B_W(COEF_W),
        .P_W(PROD_W)
    ) u_mul (
        .clk (clk),
        .load(1'b1),
        .a   (s3_diff[k]),
        .b   (coef[k]),
        .p   (s6_prod[k])
    );
  end

  always_ff @(posedge clk) begin
    s4_meta <= s3_meta;
    s5_meta <= s4_meta;
    s6_meta <= s5_meta;
  end

  // STAGES 7 TO 9 ADDER TREE
  logic                    s7_valid;
  logic                    s8_valid;
  logic                    s9_valid;
  logic signed [SUM_W-1:0] s7_sum   [4];
  logic signed [SUM_W-1:0] s8_sum   [2];
  logic signed [SUM_W-1:0] s9_sum;
  meta_t                   s7_meta;
  meta_t                   s8_meta;
  // The first-centre mark is used up in stage 7
  /* verilator lint_off UNUSEDSIGNAL */
  meta_t                   s9_meta;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s7_valid <= 1'b0;
      s8_valid <= 1'b0;
      s9_valid <= 1'b0;
    end else begin
      s7_valid <= s6_valid;
      s8_valid <= s7_valid;
      s9_valid <= s8_valid;
    end
  end

  always_ff @(posedge clk) begin
    s7_sum[0] <= SUM_W'(s6_prod[0]) + SUM_W'(s6_prod[1]);
    s7_sum[1] <= SUM_W'(s6_prod[2]) + SUM_W'(s6_prod[3]);
    s7_sum[2] <= SUM_W'(s6_prod[4]) + SUM_W'(s6_prod[5]);
    s7_sum[3] <= SUM_W'(s6_prod[6]);
    s8_sum[0] <= s7_sum[0] + s7_sum[1];
    s8_sum[1] <= s7_sum[2] + s7_sum[3];
    s9_sum    <= s8_sum[0] + s8_sum[1];
    s7_meta   <= s6_meta;
    s8_meta   <= s7_meta;
    s9_meta   <= s8_meta;
    if (s6_meta.first) begin
      s7_meta.mag <= s6_head_min;
    end
  end

  // STAGE 10 SCALE AND SATURATE
  localparam int unsigned SCALED_W = SUM_W - (COEF_W - 1);
  localparam logic signed [SCALED_W-1:0] DERIV_MAX = SCALED_W'((64'sd1 <<< (DERIV_W - 1)) - 1);
  localparam logic signed [SCALED_W-1:0] DERIV_MIN = -DERIV_MAX - 1;

  logic signed  [SCALED_W-1:0] scaled;
  logic signed  [ DERIV_W-1:0] deriv;
  deriv_point_t                result;
  deriv_point_t                out_word;

  assign scaled = SCALED_W'(s9_sum >>> (COEF_W - 1));

  always_comb begin
    if (scaled > DERIV_MAX) begin
      deriv = DERIV_W'(DERIV_MAX);
    end else if (scaled < DERIV_MIN) begin
      deriv = DERIV_W'(DERIV_MIN);
    end else begin
      deriv = DERIV_W'(scaled);
    end
    result.mag        = s9_meta.mag;
    result.deriv      = s9_meta.zero ? '0 : deriv;
    result.flags      = s9_meta.flags;
    result.slot       = s9_meta.slot;
    result.slot_pos   = s9_meta.slot_pos;
    result.step       = s9_meta.step;
    result.freq       = s9_meta.freq;
    result.last       = s9_meta.last;
    result.sweep_last = s9_meta.sweep_last;
    result.stitch     = s9_meta.stitch;
  end

  // OUTPUT QUEUE
  assign out_push = s9_valid;
  assign out_pop  = out.valid && out.ready;

  // The credit count keeps the queue from overflowing, so its ready and count
  // are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  lr_fifo #(
      .WIDTH(POINT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (out_push),
      .in_ready (),
      .in_data  (result),
      .out_valid(out.valid),
      .out_ready(out.ready),
      .out_data (out_word),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign out.data = out_word;

endmodule
