// Shared widths, record layouts and enumerations of the readout subsystem.
package lr_pkg;

  // BUILDS
  localparam int unsigned MAX_SLOTS = 16;
  localparam int unsigned MAX_LANES = 4;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned FB_MASK_W = 16;

  // Coverage is off for the build functions, which set parameters at
  // elaboration and never run in simulation.
  // verilator coverage_off
  function automatic int unsigned build_slots(bit small_build);
    return small_build ? 8 : 16;
  endfunction

  function automatic int unsigned build_lanes(bit small_build);
    return small_build ? 2 : 4;
  endfunction
  // verilator coverage_on

  // SAMPLE PATH
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned FREQ_W = 32;
  localparam int unsigned AMP_W = 16;
  localparam int unsigned UNIT_W = 16;  // signed unit sine and cosine
  localparam int unsigned ATTEN_W = 2;  // retry attenuation, 6 dB a step
  localparam int unsigned MAX_ATTEN = 3;
  localparam int unsigned QTABLE_ADDR_W = 8;
  localparam int unsigned QCORR_W = 8;  // phase bits below the table index
  localparam int unsigned WEIGHT_W = 16;
  localparam int unsigned LANE_SUM_W = 24;  // readout lane sum before the weight multiply

  // INTEGRATION
  localparam int unsigned ACC_W = 50;
  localparam int unsigned MANT_W = 24;
  localparam int unsigned EXP_W = 8;
  localparam int unsigned MAX_DWELL = 4096;
  localparam int unsigned DWELL_W = 13;
  localparam int unsigned SETTLE_W = 16;
  localparam int unsigned REPEAT_LOG2_W = 3;
  localparam int unsigned MAX_REPEAT_LOG2 = 4;
  localparam int unsigned MIN_STEP_CYCLES = 32;  // same-slot point spacing on the stream

  // SWEEPS
  localparam int unsigned MAX_POINTS = 1024;
  localparam int unsigned STEP_W = 10;  // step index within a slot's span
  localparam int unsigned POINTS_W = 11;  // point count, 1 to 1024
  localparam int unsigned SEG_STEPS = 16;
  localparam int unsigned SEG_INDEX_W = 6;
  localparam int unsigned MIN_COMB_POINTS = 64;
  localparam int unsigned DECISION_LAG = 32;
  localparam int unsigned MAX_CANDIDATES = 64;
  localparam int unsigned MAG_W = 32;
  localparam int unsigned DERIV_W = 32;
  localparam int unsigned COEF_W = 16;
  localparam int unsigned MAX_HALF_TAPS = 7;
  localparam int unsigned FRAC_W = 16;  // fraction of a step

  // HOST AND MEMORY PORTS
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_MAX_BURST = 16;

  // JOBS
  localparam int unsigned TAG_W = 8;
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned QUEUE_COUNT_W = 5;
  localparam int unsigned DESC_WORDS = 8;
  localparam int unsigned PC_W = 8;

  typedef enum logic [1:0] {
    JOB_SEARCH   = 2'd0,
    JOB_TRACK    = 2'd1,
    JOB_READOUT  = 2'd2,
    JOB_SEQUENCE = 2'd3
  } job_type_e;

  typedef enum logic {
    SIDE_SWEEP = 1'b0,
    SIDE_PULSE = 1'b1
  } side_e;

  // Descriptor, eight words as pushed through the staging registers.
  typedef struct packed {
    logic [31:0] word7;  // search: design list use and expected count
    logic [31:0] word6;  // search: reference base; pulse side: program
    logic [31:0] watchdog;  // cycles, zero disables
    logic [31:0] timing;  // dwell and settle
    logic [31:0] step;  // frequency step word
    logic [31:0] start;  // start frequency word
    logic [31:0] mask_points;  // slot mask and point count
    logic [31:0] control;  // type, options, tag, repeats
  } desc_raw_t;

  typedef struct packed {
    job_type_e                kind;
    logic                     comb;
    logic                     divide;
    logic                     trace_normalized;
    logic                     trace_enable;
    logic                     irq_on_done;
    logic [TAG_W-1:0]         tag;
    logic [REPEAT_LOG2_W-1:0] repeats_log2;
    logic [MAX_SLOTS-1:0]     slot_mask;
    logic [POINTS_W-1:0]      points;
    logic [FREQ_W-1:0]        start;
    logic [FREQ_W-1:0]        step;
    logic [SETTLE_W-1:0]      settle;
    logic [DWELL_W-1:0]       dwell;
    logic [31:0]              watchdog;
    logic [AXI_ADDR_W-1:0]    ref_base;
    logic [6:0]               expected_count;
    logic                     use_design_list;
    logic                     shot_integrals;  // pulse side: shot records carry the integrals
    logic [15:0]              shots;
    logic [PC_W-1:0]          program_start;
    logic [9:0]               play_row;  // readout job
    logic [10:0]              play_length;
    logic [9:0]               acq_row;
    logic [10:0]              acq_length;
    logic [23:0]              shot_period;
    logic [15:0]              acq_delay;
    logic                     free_gaps;  // readout job, shot gaps free for the sweep side
    logic                     fit;  // track job, circle fit of every window
  } desc_t;

  // Descriptor word fields
  localparam int unsigned CTRL_KIND_LSB = 0;
  localparam int unsigned CTRL_COMB_BIT = 2;
  localparam int unsigned CTRL_DIVIDE_BIT = 3;
  localparam int unsigned CTRL_TRACE_NORM_BIT = 4;
  localparam int unsigned CTRL_TRACE_EN_BIT = 5;
  localparam int unsigned CTRL_IRQ_BIT = 6;
  localparam int unsigned CTRL_FIT_BIT = 7;
  localparam int unsigned CTRL_TAG_LSB = 8;
  localparam int unsigned CTRL_REPEATS_LSB = 16;
  localparam int unsigned MASK_SLOTS_LSB = 0;
  localparam int unsigned MASK_POINTS_LSB = 16;
  localparam int unsigned TIMING_SETTLE_LSB = 0;
  localparam int unsigned TIMING_DWELL_LSB = 16;
  localparam int unsigned W7_EXPECTED_LSB = 0;
  localparam int unsigned W7_DESIGN_BIT = 7;
  localparam int unsigned W7_INTEGRALS_BIT = 8;
  localparam int unsigned W6_SHOTS_LSB = 0;
  localparam int unsigned W6_PC_LSB = 16;
  localparam int unsigned PULSE_ROW_LSB = 0;  // words 2 and 3 of a readout job
  localparam int unsigned PULSE_LENGTH_LSB = 16;
  localparam int unsigned W4_PERIOD_LSB = 0;
  localparam int unsigned W7_FREE_GAPS_BIT = 9;
  localparam int unsigned W7_ACQ_DELAY_LSB = 16;

  function automatic desc_t desc_unpack(desc_raw_t raw);
    desc_t d;
    d.kind = job_type_e'(raw.control[CTRL_KIND_LSB+:2]);
    d.comb = raw.control[CTRL_COMB_BIT];
    d.divide = raw.control[CTRL_DIVIDE_BIT];
    d.trace_normalized = raw.control[CTRL_TRACE_NORM_BIT];
    d.trace_enable = raw.control[CTRL_TRACE_EN_BIT];
    d.irq_on_done = raw.control[CTRL_IRQ_BIT];
    d.tag = raw.control[CTRL_TAG_LSB+:TAG_W];
    d.repeats_log2 = raw.control[CTRL_REPEATS_LSB+:REPEAT_LOG2_W];
    d.slot_mask = raw.mask_points[MASK_SLOTS_LSB+:MAX_SLOTS];
    d.points = raw.mask_points[MASK_POINTS_LSB+:POINTS_W];
    d.start = raw.start;
    d.step = raw.step;
    d.settle = raw.timing[TIMING_SETTLE_LSB+:SETTLE_W];
    d.dwell = raw.timing[TIMING_DWELL_LSB+:DWELL_W];
    d.watchdog = raw.watchdog;
    d.ref_base = raw.word6;
    d.expected_count = raw.word7[W7_EXPECTED_LSB+:7];
    d.use_design_list = raw.word7[W7_DESIGN_BIT];
    d.shot_integrals = raw.word7[W7_INTEGRALS_BIT];
    d.shots = raw.word6[W6_SHOTS_LSB+:16];
    d.program_start = raw.word6[W6_PC_LSB+:PC_W];
    d.play_row = raw.start[PULSE_ROW_LSB+:10];
    d.play_length = raw.start[PULSE_LENGTH_LSB+:11];
    d.acq_row = raw.step[PULSE_ROW_LSB+:10];
    d.acq_length = raw.step[PULSE_LENGTH_LSB+:11];
    d.shot_period = raw.timing[W4_PERIOD_LSB+:24];
    d.acq_delay = raw.word7[W7_ACQ_DELAY_LSB+:16];
    d.free_gaps = raw.word7[W7_FREE_GAPS_BIT];
    d.fit = raw.control[CTRL_FIT_BIT];
    return d;
  endfunction

  localparam int unsigned THRESH_MULT_W = 16;
  localparam int unsigned THRESH_FRAC_W = 8;
  localparam logic [THRESH_MULT_W-1:0] HYST_MULT_RESET = 16'h0040;  // 0.25 times the noise level
  localparam logic [THRESH_MULT_W-1:0] PROM_MULT_RESET = 16'h0380;  // 3.5 times the noise level

  // Global configuration, shadowed for each job when it starts.
  typedef struct packed {
    logic [23:0] delay;  // loop and cable delay, samples, 8 fraction bits
    logic [MANT_W-1:0] clamp_mant;  // near-zero reference threshold
    logic signed [EXP_W-1:0] clamp_exp;
    logic signed [EXP_W-1:0] mag_shift;
    logic [3:0] sg_half_taps;  // 2 to 7
    logic [MAX_HALF_TAPS-1:0][COEF_W-1:0] sg_coef;  // c1 first, Q1.15
    logic [DERIV_W-1:0] hysteresis;  // arming level below zero
    logic [MAG_W-1:0] prominence;  // minimum accepted prominence
    logic [FREQ_W-1:0] tolerance;  // design match tolerance
    logic [FREQ_W-1:0] min_spacing;
    logic [FREQ_W-1:0] retune_threshold;
    logic [FREQ_W-1:0] capture_range;
    logic [15:0] bus_timeout;  // cycles, zero disables
    logic [15:0] ringdown;  // pulse side, cycles without quiet before a free interval ends
    logic thresh_mode;  // detector thresholds from each slot's noise level
    logic [THRESH_MULT_W-1:0] hyst_mult;  // multiples of the noise level, 8 fraction bits
    logic [THRESH_MULT_W-1:0] prom_mult;
    logic [31:0] lo_freq;  // [30:0] RF of word 0 in units of 2^16 words, [31] lower sideband
    logic [31:0] fit_residual_limit;  // relative RMS residual, 24 fraction bits
  } cfg_t;

  // TONE TABLE
  typedef struct packed {
    logic [FREQ_W-1:0]  freq;
    logic [AMP_W-1:0]   amp;
    logic [15:0]        angle;      // discriminator rotation, turns times 2^16
    logic signed [31:0] threshold;
  } tone_entry_t;

  // POINT WORD
  // The 64-bit point word is the trace record body, the reference entry and
  // the segment buffer entry. Its value is (mant_i + j mant_q) * 2^exp.
  typedef struct packed {
    logic adc_over;
    logic dac_clip;
    logic gap;
    logic unlock;
    logic clamp;
    logic retried;
    logic flagged;
    logic reserved;
  } point_flags_t;

  typedef struct packed {
    logic signed [MANT_W-1:0] mant_i;
    logic signed [MANT_W-1:0] mant_q;
    logic signed [EXP_W-1:0]  exp;
    point_flags_t             flags;
  } point_word_t;

  // Point stream from the segment buffer to the normalizer
  typedef struct packed {
    point_word_t       word;
    logic [SLOT_W-1:0] slot;
    logic [SLOT_W-1:0] slot_pos;    // position of the slot in its comb
    logic [STEP_W-1:0] step;        // step index within the slot's span
    logic [FREQ_W-1:0] freq;
    logic              last;        // last point of this slot's data
    logic              sweep_last;  // last point of the sweep
  } point_t;

  // Demodulator dump, one slot per transfer
  typedef struct packed {
    point_word_t       word;
    logic [SLOT_W-1:0] slot;
  } dump_t;

  // Normalizer output towards the trace ring and the derivative filter
  typedef struct packed {
    point_word_t       word;        // raw or normalized, per descriptor
    logic [MAG_W-1:0]  mag;         // magnitude in fixed point
    logic [SLOT_W-1:0] slot;
    logic [SLOT_W-1:0] slot_pos;
    logic [STEP_W-1:0] step;
    logic [FREQ_W-1:0] freq;
    logic              last;
    logic              sweep_last;
  } norm_point_t;

  // Derivative filter output towards the dip detector
  typedef struct packed {
    logic [MAG_W-1:0]          mag;
    logic signed [DERIV_W-1:0] deriv;
    point_flags_t              flags;
    logic [SLOT_W-1:0]         slot;
    logic [SLOT_W-1:0]         slot_pos;
    logic [STEP_W-1:0]         step;        // step index of the centre point
    logic [FREQ_W-1:0]         freq;        // frequency word of the centre point
    logic                      last;
    logic                      sweep_last;
    logic                      stitch;      // produced by a stitch pass
  } deriv_point_t;

  // DIP CANDIDATE
  typedef struct packed {
    logic edge_candidate;
    logic unreliable;
    logic stitched;
    logic merged;
    logic extra;
    logic missing;
    logic reserved1;
    logic reserved0;
  } cand_flags_t;

  typedef struct packed {
    logic [FREQ_W-1:0] freq;        // frequency word of the point left of the crossing
    logic [FRAC_W-1:0] frac;        // crossing position past that point, in steps
    logic [MAG_W-1:0]  depth;       // baseline minus minimum
    logic [MAG_W-1:0]  prominence;
    logic [15:0]       width;       // at half depth, steps with 4 fraction bits
    logic [STEP_W-1:0] step;
    logic [SLOT_W-1:0] slot;
    cand_flags_t       flags;
    logic [MAG_W-1:0]  noise;       // slot's mean |m[n] - 2m[n-1] + m[n-2]| at the decision
  } cand_t;

  // RECORDS
  // Every record starts with a header word. The DMA engine writes the ring's
  // sequence number, so producers leave that field zero.
  typedef enum logic [7:0] {
    REC_TRACE   = 8'h01,
    REC_DIP     = 8'h02,
    REC_ASSIGN  = 8'h03,
    REC_SEGMENT = 8'h04,
    REC_ERROR   = 8'h05,
    REC_DONE    = 8'h06,
    REC_TRACK   = 8'h07,
    REC_FIT     = 8'h08,
    REC_SHOT    = 8'h10,
    REC_ACQ     = 8'h11
  } rec_type_e;

  typedef struct packed {
    logic [15:0] info;    // trace: step index; segment: segment index
    logic [15:0] seq;
    logic [7:0]  aux;
    logic [7:0]  tag;
    logic [7:0]  length;  // words, header included
    rec_type_e   kind;
  } rec_header_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } rec_beat_t;

  localparam int unsigned REC_DIP_WORDS = 4;
  localparam int unsigned REC_SEGMENT_WORDS = 2;
  localparam int unsigned REC_ERROR_WORDS = 4;
  localparam int unsigned REC_DONE_WORDS = 2;
  localparam int unsigned REC_FIT_WORDS = 7;

  typedef enum logic [1:0] {
    RING_TRACE   = 2'd0,
    RING_REPORT  = 2'd1,
    RING_READOUT = 2'd2
  } ring_e;

  localparam int unsigned NUM_RINGS = 3;

  // Twice the ring's longest record, so that a record and the pad before it
  // fit an empty ring wherever its head stands
  function automatic logic [23:0] ring_min_size(int unsigned ring, int unsigned num_slots);
    int unsigned words;
    if (ring == 32'(RING_TRACE)) begin
      words = num_slots + 1;
    end else if (ring == 32'(RING_REPORT)) begin
      words = REC_FIT_WORDS;
    end else begin
      words = num_slots + 2;
    end
    return 24'(16 * words);
  endfunction

  // SEGMENTS AND VERDICTS
  typedef enum logic [2:0] {
    VERDICT_RELEASE         = 3'd0,
    VERDICT_RETRY_LOWER     = 3'd1,
    VERDICT_RELEASE_CLIPPED = 3'd2,
    VERDICT_WAIT_LOCK       = 3'd3,
    VERDICT_REMEASURE       = 3'd4,
    VERDICT_RELEASE_GAP     = 3'd5,
    VERDICT_ABORT           = 3'd6
  } verdict_e;

  typedef struct packed {
    logic clipped;  // ADC overrange or DAC clip
    logic unlock;
    logic gap;
  } seg_flags_t;

  typedef struct packed {
    logic [SEG_INDEX_W-1:0] index;
    logic [ATTEN_W-1:0]     atten;
    logic [1:0]             retries;
    logic [1:0]             gap_retries;
    seg_flags_t             flags;
  } seg_state_t;

  // JOB COMPLETION
  typedef enum logic [3:0] {
    DONE_OK         = 4'd0,
    DONE_HOST_ABORT = 4'd1,
    DONE_WATCHDOG   = 4'd2,
    DONE_DESC_ERROR = 4'd3,
    DONE_AXI_ERROR  = 4'd4,
    DONE_BUS_FAULT  = 4'd5,
    DONE_RING       = 4'd6,
    DONE_PROGRAM    = 4'd7
  } done_status_e;

  typedef enum logic [1:0] {
    AXI_OKAY   = 2'b00,
    AXI_EXOKAY = 2'b01,
    AXI_SLVERR = 2'b10,
    AXI_DECERR = 2'b11
  } axi_resp_e;

  // Error events of one job, counted by the error monitor
  typedef struct packed {
    logic adc_over;
    logic dac_clip;
    logic gap;
    logic unlock;
    logic clamp;
    logic fifo_overflow;
    logic cand_overflow;
    logic axi_error;
    logic watchdog;
    logic desc_error;
    logic bus_fault;
  } err_bits_t;

  // WINDOW RE-SEARCH
  // One single-tone window that the bin assigner asks the sweep sequencer to
  // measure after a pass. Search windows lie on the grid of the original
  // sweep: the first point is step first_step of grid position first_pos,
  // and the walk carries into position first_pos + 1 after step P - 1.
  localparam int unsigned RESEARCH_POINTS = 64;  // search re-search window

  typedef struct packed {
    logic [SLOT_W-1:0]        slot;          // slot that plays the window
    logic [FREQ_W-1:0]        start;         // frequency word of the first point
    logic [POINTS_W-1:0]      points;        // 1 to 1,024
    logic [SLOT_W-1:0]        first_pos;     // grid position of the first point
    logic [STEP_W-1:0]        first_step;    // grid step of the first point
    logic [REPEAT_LOG2_W-1:0] repeats_log2;  // at most 4
    logic                     last;          // last window of this pass
  } window_t;

  // PULSE SIDE
  localparam int unsigned ENV_ROWS = 1024;  // envelope and weight rows
  localparam int unsigned ENV_ADDR_W = 10;
  localparam int unsigned ENV_LEN_W = 11;  // 1 to 1,024 cycles
  localparam int unsigned ACQ_DELAY_W = 16;
  localparam int unsigned PROG_DEPTH = 256;
  localparam int unsigned INSTR_W = 64;  // sequencer instruction

  // Program errors of the feedback sequencer, in error record order
  typedef struct packed {
    logic overlap;
    logic pc_overrun;
    logic stack_underflow;
    logic stack_overflow;
    logic illegal;
  } prog_error_t;

  // Reference read plan for one sweep or window. Entries are addressed on the
  // grid of the recording sweep: entry = step * rec_slots + slot_pos, and the
  // position carries into the next sub-band after step rec_points - 1.
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;
    logic [SLOT_W:0]       rec_slots;   // slots of the recording sweep, 1 to 16
    logic [POINTS_W-1:0]   rec_points;  // points per slot of the recording sweep
    logic [SLOT_W-1:0]     first_pos;   // grid position of the first point
    logic [STEP_W-1:0]     first_step;
    logic [15:0]           count;       // entries to read
    logic                  window;      // one slot walking the grid, else the whole sweep in order
  } ref_plan_t;

  // CIRCLE FIT
  localparam int unsigned FIT_MIN_POINTS = 32;  // least P of a fit job
  localparam int unsigned FIT_BANK_DEPTH = 1024;
  localparam int unsigned FIT_FRAC_W = 6;  // fraction bits of a coordinate below the common scale
  localparam int unsigned FIT_COORD_W = MANT_W + FIT_FRAC_W;
  localparam int unsigned FIT_SLACK = 512;  // a fit ends within 4 N + FIT_SLACK cycles of its last point

  typedef enum logic [1:0] {
    FIT_FIRST          = 2'd0,  // the slot's own window of P points
    FIT_REMEASURE      = 2'd1,  // its unlock re-measure
    FIT_WIDE           = 2'd2,  // wide re-search of 2P points
    FIT_WIDE_REMEASURE = 2'd3   // the wide window's unlock re-measure
  } fit_window_e;

  // FIT record status, one reason per bit that a value may not be trusted
  typedef struct packed {
    logic no_result;        // the slot has no fitted window
    logic residual_high;
    logic no_lo;            // LO_FREQ was zero
    logic qi_not_positive;
    logic ambiguous;        // a level was crossed more than once
    logic no_crossing;
    logic degenerate;       // determinant or radius not above its floor
    logic flagged_points;
  } fit_status_t;

  // One slot's fit, in the fields and formats of the FIT record
  typedef struct packed {
    fit_status_t              status;
    fit_window_e              window;
    logic [POINTS_W-1:0]      points;
    logic [FREQ_W-1:0]        f0_word;
    logic [FRAC_W-1:0]        f0_frac;
    logic [31:0]              ql;        // 8 fraction bits, saturating
    logic [31:0]              qc;        // |Qc|, 8 fraction bits, saturating
    logic [31:0]              qi;        // 8 fraction bits, saturating
    logic signed [31:0]       phi;       // turns times 2^32
    logic [31:0]              diameter;  // d, 30 fraction bits
    logic [MANT_W-1:0]        p_mag;     // |P| at 2^exp
    logic [31:0]              residual;  // 24 fraction bits, saturating
    logic [MANT_W-1:0]        radius;    // at 2^exp
    logic signed [MANT_W-1:0] centre_i;  // at 2^exp
    logic signed [MANT_W-1:0] centre_q;
    logic signed [EXP_W-1:0]  exp;       // common scale of the window plus one
  } fit_result_t;

  // Window handed from the window store to the fit datapath
  typedef struct packed {
    logic [SLOT_W-1:0]       slot;
    fit_window_e             window;
    logic [POINTS_W-1:0]     points;      // N, 32 to 1,024
    logic signed [EXP_W-1:0] scale;       // largest exponent of the window's points
    logic                    flagged;     // a point carried adc_over, gap, unlock, clamp or flagged
    logic [FREQ_W-1:0]       first_freq;  // frequency word of entry 0
    logic                    reversed;    // RF order runs from entry N-1 down to entry 0
  } fit_window_t;

  // One stored point in a pass, conjugated for the lower sideband, in RF order.
  // Its value is (x + j y) 2^(scale - FIT_FRAC_W).
  typedef struct packed {
    logic signed [FIT_COORD_W-1:0] x;
    logic signed [FIT_COORD_W-1:0] y;
    logic [STEP_W-1:0]             index;  // position in RF order, 0 to N-1
    logic                          last;
  } fit_point_t;

endpackage
