// Types and functions shared by the parts of the dip detector.
package lr_dip_pkg;
  import lr_pkg::*;

  localparam int unsigned HIST_COUNT_W = $clog2(DECISION_LAG + 1);  // 0 to 32 points
  localparam int unsigned EDGE_FRAC_W = 4;  // width edges in sixteenths of a step
  localparam int unsigned HEAD_POINTS = 64;  // head window of a comb sub-band
  localparam int unsigned SUPPRESS_POINTS = 32;  // head points left to the sub-band below
  localparam int unsigned NOISE_SHIFT = 6;  // the noise average weighs each point by 1/64
  localparam int unsigned NOISE_CLIP_SHIFT = 4;  // later values limited to four times the average
  localparam int unsigned NOISE_WARMUP = 16;  // points before the limit applies
  localparam int unsigned NOISE_W = MAG_W + NOISE_SHIFT;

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

endpackage
