// Types and functions shared by the parts of the dip detector.
package lr_dip_pkg;
  import lr_pkg::*;

  localparam int unsigned HIST_COUNT_W = $clog2(DECISION_LAG + 1);  // 0 to 32 points
  localparam int unsigned EDGE_FRAC_W = 4;  // width edges in sixteenths of a step
  localparam int unsigned HEAD_POINTS = 64;  // head window of a comb sub-band
  localparam int unsigned SUPPRESS_POINTS = 32;  // head points left to the sub-band below
  localparam int unsigned NOISE_SHIFT = 6;  // the noise average weighs each point by 1/64
  localparam int unsigned NOISE_CLIP_SHIFT = 4;  // later values above four times the level dropped
  localparam int unsigned NOISE_LIMIT_AFTER = 8;  // updates before large values are dropped
  localparam int unsigned NOISE_READY = 24;  // updates before noise thresholds arm a slot
  localparam int unsigned NEAR_POINTS = 3;  // points each side of a crossing that never stop a shoulder
  localparam int unsigned NOISE_FULL = 64;
  localparam int unsigned NOISE_W = MAG_W + NOISE_SHIFT;
  localparam int unsigned NOISE_COUNT_W = $clog2(NOISE_FULL + 1);
  localparam int unsigned NOISE_STEP_W = NOISE_W + 1;
  localparam int unsigned NIBBLE_PRODUCT_W = MAG_W + 4;
  localparam int unsigned PAIR_PRODUCT_W = MAG_W + 8;
  localparam int unsigned THRESH_PRODUCT_W = MAG_W + THRESH_MULT_W;

  // A point as the derivative filter takes it, from the input or a stitch pass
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
  } filter_in_t;

  // Everything a decided crossing needs for its candidate
  typedef struct packed {
    logic [FREQ_W-1:0]       freq;
    logic [STEP_W-1:0]       step;
    logic [SLOT_W-1:0]       slot;
    logic [MAG_W-1:0]        min_mag;
    logic [MAG_W-1:0]        left_max;
    logic [MAG_W-1:0]        right_max;
    logic [DERIV_W-1:0]      frac_num;
    logic [DERIV_W-1:0]      frac_den;
    logic [HIST_COUNT_W-1:0] left_k;
    logic [MAG_W-1:0]        left_num;
    logic [MAG_W-1:0]        left_den;
    logic [HIST_COUNT_W-1:0] right_r;
    logic [MAG_W-1:0]        right_num;
    logic [MAG_W-1:0]        right_den;
    logic                    edge_candidate;
    logic                    unreliable;
    logic                    stitched;
    logic [MAG_W-1:0]        noise;
  } decision_t;

  typedef struct packed {
    logic [FREQ_W-1:0]       freq;
    logic [STEP_W-1:0]       step;
    logic [SLOT_W-1:0]       slot;
    logic [MAG_W-1:0]        depth;
    logic [MAG_W-1:0]        prominence;
    logic [HIST_COUNT_W-1:0] left_k;
    logic [HIST_COUNT_W-1:0] right_r;
    logic                    edge_candidate;
    logic                    unreliable;
    logic                    stitched;
    logic [MAG_W-1:0]        noise;
  } body_t;

  typedef struct packed {
    logic [FRAC_W-1:0]      frac;
    logic [EDGE_FRAC_W-1:0] left_frac;
    logic [EDGE_FRAC_W-1:0] right_frac;
  } quot_t;

  function automatic logic [MAG_W-1:0] prominence_of(
      logic [MAG_W-1:0] left_max, logic [MAG_W-1:0] right_max, logic [MAG_W-1:0] min_mag);
    return ((left_max < right_max) ? left_max : right_max) - min_mag;
  endfunction

  function automatic logic [MAG_W-1:0] depth_of(
      logic [MAG_W-1:0] left_max, logic [MAG_W-1:0] right_max, logic [MAG_W-1:0] min_mag);
    return MAG_W'(({1'b0, left_max} + {1'b0, right_max}) >> 1) - min_mag;
  endfunction

  // Per-slot state of the dip detector, with the open window
  typedef struct packed {
    logic                      armed;
    logic                      open;
    logic signed [DERIV_W-1:0] deriv_prev;
    logic [FREQ_W-1:0]         cross_freq;   // point left of the crossing
    logic [STEP_W-1:0]         cross_step;
    logic signed [DERIV_W-1:0] deriv_left;
    logic signed [DERIV_W-1:0] deriv_right;
    logic [MAG_W-1:0]          min_mag;
    logic [MAG_W-1:0]          left_max;
    logic [MAG_W-1:0]          right_max;
    logic                      right_stop;   // a window point fell below the minimum
    logic [MAG_W-1:0]          level;        // half-depth level
    logic [HIST_COUNT_W-1:0]   left_k;       // left edge lies between points c-k and c-k+1
    logic [MAG_W-1:0]          left_num;
    logic [MAG_W-1:0]          left_den;
    logic                      right_found;
    logic [HIST_COUNT_W-1:0]   right_r;      // right edge lies between points c+r-1 and c+r
    logic [MAG_W-1:0]          right_num;
    logic [MAG_W-1:0]          right_den;
    logic [HIST_COUNT_W-1:0]   lag;          // window points from the crossing on
    logic                      unreliable;
    logic                      short_left;
    logic                      start;        // window opened at the first point of the data
    logic [NOISE_W-1:0]        noise_total;  // 64 times the noise level
    logic [NOISE_COUNT_W-1:0]  noise_count;  // level updates, saturating
  } slot_state_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the window fields of the slot state make a decision
  function automatic decision_t make_decision(slot_state_t window, logic [SLOT_W-1:0] slot,
                                              logic stitched);
    decision_t decision;
    decision.freq           = window.cross_freq;
    decision.step           = window.cross_step;
    decision.slot           = slot;
    decision.min_mag        = window.min_mag;
    decision.left_max       = window.start ? window.right_max : window.left_max;
    decision.right_max      = window.right_max;
    decision.frac_num       = -window.deriv_left;
    decision.frac_den       = window.deriv_right - window.deriv_left;
    decision.left_k         = window.left_k;
    decision.left_num       = window.left_num;
    decision.left_den       = window.left_den;
    decision.right_r        = window.right_r;
    decision.right_num      = window.right_num;
    decision.right_den      = window.right_den;
    decision.edge_candidate = window.short_left;
    decision.unreliable     = window.unreliable;
    decision.stitched       = stitched;
    decision.noise          = MAG_W'(window.noise_total >> NOISE_SHIFT);
    return decision;
  endfunction

  // Both signs of the second difference are formed in the stage before, so
  // this one only selects and saturates.
  function automatic logic [MAG_W-1:0] second_size(logic signed [MAG_W+1:0] second,
                                                   logic signed [MAG_W+1:0] negated);
    logic [MAG_W+1:0] size;
    size = second[MAG_W+1] ? negated : second;
    return (size[MAG_W+1:MAG_W] != '0) ? '1 : size[MAG_W-1:0];
  endfunction

  // Update weight of the noise level, min(6, floor(log2(n + 1)))
  function automatic logic [2:0] noise_weight(logic [NOISE_COUNT_W-1:0] count);
    logic [2:0] weight;
    if (count >= NOISE_COUNT_W'(63)) begin
      weight = 3'd6;
    end else if (count >= NOISE_COUNT_W'(31)) begin
      weight = 3'd5;
    end else if (count >= NOISE_COUNT_W'(15)) begin
      weight = 3'd4;
    end else if (count >= NOISE_COUNT_W'(7)) begin
      weight = 3'd3;
    end else if (count >= NOISE_COUNT_W'(3)) begin
      weight = 3'd2;
    end else if (count >= NOISE_COUNT_W'(1)) begin
      weight = 3'd1;
    end else begin
      weight = 3'd0;
    end
    return weight;
  endfunction

  // Threshold from the product of the level and a multiple with 8 fraction bits
  function automatic logic [MAG_W-1:0] scaled_threshold(logic [THRESH_PRODUCT_W-1:0] product);
    return (product[THRESH_PRODUCT_W-1:MAG_W+THRESH_FRAC_W] != '0) ? '1 :
        product[MAG_W+THRESH_FRAC_W-1:THRESH_FRAC_W];
  endfunction
endpackage
