// Formal harness of the sweep sequencer, following one freely chosen point to its release.
module lr_sweep_seq_fv
  import lr_pkg::*;
#(
    parameter  int unsigned NUM_SLOTS     = 2,
    parameter  int unsigned LANES         = 2,
    parameter  int unsigned SEGMENT_STEPS = 2,
    parameter  int unsigned POINTS        = 4,
    parameter  int unsigned SLOT_MASK     = 3,
    parameter  bit          TRACK         = 1'b1,
    parameter  bit          COMB          = 1'b0,
    parameter  int unsigned DWELL         = 64,
    parameter  int unsigned SETTLE        = 0,
    parameter  int unsigned TOKEN_W       = 1,
    parameter  int unsigned GOAL          = 0,     // 0 checks the properties, else names a goal
    parameter  bit          STEER         = 1'b0,  // a fixed calm surrounding, for goals
    parameter  int unsigned GOAL_RETRIES  = 0,     // with STEER, new measurements of each segment
    parameter  bit          INVARIANTS    = 1'b1,  // the induction invariants, off for a search
    parameter  bit          WINDOWS       = 1'b0,  // re-search windows, the followed point in one
    localparam int unsigned SLOT_BITS     = $clog2(NUM_SLOTS),
    localparam int unsigned ROW_BITS      = $clog2(SEGMENT_STEPS)
) (
    input logic clk,
    input logic rst_n,

    // Job
    input logic start,
    input logic halt,

    // Surroundings
    input logic         quiet,
    input logic         lo_locked,
    input logic         verdict_ack,
    input verdict_e     verdict_value,
    input point_flags_t dump_flags,
    input logic [TOKEN_W-1:0] dump_token,
    input logic         points_ready,
    input logic         records_ready,
    input logic         plan_ready,

    // Choice of the followed point, taken at the start of each job
    input logic [SLOT_W-1:0] pick_slot,
    input logic [SLOT_W-1:0] pick_pos,
    input logic [STEP_W-1:0] pick_step,

    // Re-search window requests, and the choice of a window and its point
    input logic                win_valid,
    input window_t             win_data,
    input logic                pick_window,
    input logic [POINTS_W-1:0] pick_index
);

  // RESET SEQUENCE
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // JOB SHAPE
  // The descriptor is fixed per task. Its shape follows here as constants.
  localparam int unsigned K = COMB && !TRACK ? $countones(SLOT_MASK) : 1;
  localparam int unsigned LAST_SEG = (POINTS - 1) / SEGMENT_STEPS;
  localparam int unsigned LAST_STEPS = POINTS - LAST_SEG * SEGMENT_STEPS;

  function automatic int unsigned lowest_slot(int unsigned mask);
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      if (mask[slot]) return slot;
    end
    return 0;
  endfunction

  function automatic int unsigned highest_slot(int unsigned mask);
    int unsigned top = 0;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      if (mask[slot]) top = slot;
    end
    return top;
  endfunction

  localparam int unsigned FIRST_SLOT = lowest_slot(SLOT_MASK);
  localparam int unsigned TOP_SLOT = highest_slot(SLOT_MASK);

  desc_t desc;

  always_comb begin
    desc = '0;
    desc.kind = TRACK ? JOB_TRACK : JOB_SEARCH;
    desc.comb = COMB;
    desc.slot_mask = MAX_SLOTS'(SLOT_MASK);
    desc.points = POINTS_W'(POINTS);
    desc.start = 32'h0100_0000;
    desc.step = 32'h0010_0000;  // P * step on the comb grid up to P = 64
    desc.settle = SETTLE_W'(SETTLE);
    desc.dwell = DWELL_W'(DWELL);
    desc.tag = 8'h5a;
  end

  // JOB SOURCE
  // A job starts only when none is active and ends by a halt at any time.
  logic active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (start) begin
      active <= 1'b1;
    end else if (halt) begin
      active <= 1'b0;
    end
  end

  logic verdict_req;
  logic second_cycle = 1'b0;
  logic [1:0] steer_retries;  // verdicts that measured the open segment again

  always_ff @(posedge clk) begin
    if (!rst_n || verdict_ack && (verdict_value != VERDICT_RETRY_LOWER)) begin
      steer_retries <= '0;
    end else if (verdict_ack) begin
      steer_retries <= steer_retries + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    second_cycle <= first_cycle;
  end

  always_comb begin
    if (!first_cycle) begin
      assume (rst_n);
      assume (!(start && active));
      assume (!(halt && !active));
      // acknowledge only while a verdict is requested, with any verdict code
      assume (!verdict_ack || verdict_req);
    end
    // A goal needs only one trace, so its search runs in a calm
    // surrounding: one job, always quiet and locked, every stream ready and
    // every verdict at once. Each segment is measured again GOAL_RETRIES
    // times, clipped, and then released, flagged when it was measured again.
    // The dumped points and the followed point stay free.
    if (STEER && !first_cycle) begin
      assume (start == second_cycle);
      assume (!halt && quiet && lo_locked && points_ready && records_ready && plan_ready);
      assume (verdict_ack == verdict_req);
      assume (verdict_value == ((steer_retries < 2'(GOAL_RETRIES)) ? VERDICT_RETRY_LOWER :
                                (GOAL_RETRIES != 0) ? VERDICT_RELEASE_CLIPPED : VERDICT_RELEASE));
      // one request, always offered and followed: two points on slot 1
      // from the sweep's last step, so a search clips it to one
      assume (win_valid && pick_window);
      assume (win_data == window_t'{slot: SLOT_W'(1), start: '0, points: POINTS_W'(2),
                                    first_pos: '0, first_step: STEP_W'(POINTS - 1),
                                    repeats_log2: '0, last: 1'b1});
    end
  end

  // UNIT
  lr_job_if job ();
  lr_tone_src_if #(.NUM_SLOTS(NUM_SLOTS)) tone ();
  lr_pulse_state_if #(.NUM_SLOTS(NUM_SLOTS)) pulse_state ();
  lr_demod_ctrl_if #(.NUM_SLOTS(NUM_SLOTS)) demod ();
  lr_stream_if #(.T(dump_t)) dump ();
  lr_verdict_if verdict ();
  lr_tone_table_if #(.NUM_SLOTS(NUM_SLOTS)) tone_table ();
  lr_stream_if #(.T(point_t)) points ();
  lr_stream_if #(.T(rec_beat_t)) seg_records ();
  lr_stream_if #(.T(ref_plan_t)) ref_plan ();
  lr_window_if windows ();

  assign job.start = start;
  assign job.active = active;
  assign job.desc = desc;
  assign job.cfg = '0;
  assign job.abort = 1'b0;
  assign job.halt = halt;
  assign job.done = 1'b0;
  assign job.status = DONE_OK;

  assign pulse_state.busy = '0;
  assign pulse_state.quiet = quiet;
  assign verdict.ack = verdict_ack;
  assign verdict.verdict = verdict_value;
  assign verdict_req = verdict.req;

  // Track windows centre on these table entries
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      tone_table.active[slot] = '0;
      tone_table.active[slot].freq = 32'h0200_0000 + 32'(slot) * 32'h0040_0000;
    end
  end

  assign tone_table.pending = '0;
  assign points.ready = points_ready;
  assign seg_records.ready = records_ready;
  assign ref_plan.ready = plan_ready;
  // Re-search windows only where the task asks for them
  assign windows.valid = WINDOWS ? win_valid : 1'b0;
  assign windows.data = WINDOWS ? win_data : '0;

  logic desc_error;

  lr_sweep_seq #(
      .NUM_SLOTS    (NUM_SLOTS),
      .LANES        (LANES),
      .SEGMENT_STEPS(SEGMENT_STEPS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .job(job),
      .tone(tone),
      .pulse_state(pulse_state),
      .demod(demod),
      .dump(dump),
      .lo_locked(lo_locked),
      .verdict(verdict),
      .tone_table(tone_table),
      .points(points),
      .seg_records(seg_records),
      .ref_plan(ref_plan),
      .window(windows),
      .desc_error(desc_error)
  );

  // WINDOW REQUESTS
  // The requester holds a request until it is taken and keeps it within the
  // limits of the interface: 1 to 64 * SEGMENT_STEPS points (the segment
  // index of the window), repeats of at most 16, a real slot, and in a
  // search a first point inside the recorded span. Everything else is free.
  localparam int unsigned WIN_MAX_POINTS = (64 * SEGMENT_STEPS < MAX_POINTS) ?
      64 * SEGMENT_STEPS : MAX_POINTS;

  logic    take;
  logic    w_prev_valid;
  logic    w_prev_ready;
  window_t w_prev_data;

  assign take = windows.valid && windows.ready;

  always_ff @(posedge clk) begin
    w_prev_valid <= windows.valid && active && !halt && !start;
    w_prev_ready <= windows.ready;
    w_prev_data  <= win_data;
  end

  always_comb begin
    if (WINDOWS && !first_cycle) begin
      if (active && !start && w_prev_valid && !w_prev_ready) begin
        assume (win_valid && (win_data == w_prev_data));
      end
      if (win_valid) begin
        assume (win_data.points != '0 && win_data.points <= POINTS_W'(WIN_MAX_POINTS));
        assume (win_data.repeats_log2 <= REPEAT_LOG2_W'(MAX_REPEAT_LOG2));
        assume (win_data.slot < SLOT_W'(NUM_SLOTS));
        if (!TRACK) begin
          assume (win_data.first_pos < SLOT_W'(K));
          assume (win_data.first_step < STEP_W'(POINTS));
        end
      end
    end
  end

  // points a window measures, clipped to the recorded span in a search
  function automatic logic [15:0] clip_count(window_t request);
    logic [15:0] span_left;
    span_left = 16'(K * POINTS) - (16'(request.first_pos) * 16'(POINTS) + 16'(request.first_step));
    return (!TRACK && (span_left < 16'(request.points))) ? span_left : 16'(request.points);
  endfunction

  // slot position and step of point n of a window: the walk of the grid
  function automatic logic [SLOT_W+STEP_W-1:0] walk(logic [SLOT_W-1:0] first_pos,
                                                   logic [STEP_W-1:0] first_step,
                                                   logic [15:0] n);
    logic [15:0] grid;
    if (TRACK) return {first_pos, STEP_W'(16'(first_step) + n)};
    grid = 16'(first_pos) * 16'(POINTS) + 16'(first_step) + n;
    return {SLOT_W'(grid / 16'(POINTS)), STEP_W'(grid % 16'(POINTS))};
  endfunction

  // DEMODULATOR DUMP MODEL
  // After a dump, one point per requested slot leaves in ascending slot
  // order, one a cycle, two cycles later. Each point carries a free token in
  // its mantissa and free demodulator flags.
  logic                 flush;
  logic [NUM_SLOTS-1:0] pending;
  logic [SLOT_BITS-1:0] next_slot;
  logic                 stage_valid;
  logic [SLOT_BITS-1:0] stage_slot;

  assign flush = halt || !(active || start);

  always_comb begin
    next_slot = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (pending[slot]) begin
        next_slot = SLOT_BITS'(slot);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pending     <= '0;
      stage_valid <= 1'b0;
      dump.valid  <= 1'b0;
    end else begin
      if (demod.dump) begin
        pending <= demod.slots;
      end else if (pending != '0) begin
        pending[next_slot] <= 1'b0;
      end
      stage_valid <= (pending != '0);
      dump.valid  <= stage_valid;
    end
    stage_slot <= next_slot;
    dump.data <= '0;
    dump.data.slot <= SLOT_W'(stage_slot);
    dump.data.word.mant_i <= MANT_W'(dump_token);
    dump.data.word.flags.adc_over <= dump_flags.adc_over;
    dump.data.word.flags.dac_clip <= dump_flags.dac_clip;
    dump.data.word.flags.gap <= dump_flags.gap;
  end

  assign demod.busy = (pending != '0) || stage_valid || dump.valid;

  // SEGMENT MODEL
  // The steps of the sweep as the dumps and verdicts at the ports number
  // them: a measurement starts at the first step of its segment and each
  // dump measures the next step. A release moves on to the next segment, and
  // after the last one to the next track window. After the job's own
  // windows each taken re-search window is measured the same way. Any other
  // verdict that measures again starts the segment over, and any code that
  // stops leaves the model stopped.
  logic                   reset_model;
  logic [   SLOT_BITS-1:0] m_slot;  // window slot of a track job
  logic [ SEG_INDEX_W-1:0] m_seg;
  logic [             4:0] m_step;  // dumps of this measurement
  logic                    m_done;  // every window of the job's own sweep released
  logic                    m_stop;  // a verdict stopped the job
  logic                    m_win;  // a re-search window is taken and not all released
  logic                    w_any;  // a window was taken in this job
  logic [   SLOT_W-1:0]    w_slot;  // the latest window taken
  logic [   SLOT_W-1:0]    w_first_pos;
  logic [   STEP_W-1:0]    w_first_step;
  logic [            15:0] w_count;
  logic [    POINTS_W-1:0] w_points;
  logic                    w_last;
  logic [REPEAT_LOG2_W-1:0] w_repeats;
  logic [ SEG_INDEX_W-1:0] w_last_seg;
  logic [             4:0] w_last_steps;
  logic [             4:0] m_seg_steps;
  logic                    m_last_seg;
  logic                    m_last_window;
  logic                    release_verdict;
  logic                    measure_verdict;

  assign reset_model = !rst_n || halt || start;
  assign w_last_seg = SEG_INDEX_W'((w_count - 1'b1) >> ROW_BITS);
  assign w_last_steps = 5'((w_count - 1'b1) & 16'(SEGMENT_STEPS - 1)) + 5'd1;
  assign m_last_seg = m_win ? (m_seg == w_last_seg) : (m_seg == SEG_INDEX_W'(LAST_SEG));
  assign m_seg_steps = !m_last_seg ? 5'(SEGMENT_STEPS) : m_win ? w_last_steps : 5'(LAST_STEPS);
  assign m_last_window = m_win || !TRACK || (m_slot == SLOT_BITS'(TOP_SLOT));
  assign release_verdict = verdict_ack && ((verdict_value == VERDICT_RELEASE) ||
      (verdict_value == VERDICT_RELEASE_CLIPPED) || (verdict_value == VERDICT_RELEASE_GAP));
  assign measure_verdict = verdict_ack && ((verdict_value == VERDICT_RETRY_LOWER) ||
      (verdict_value == VERDICT_REMEASURE) || (verdict_value == VERDICT_WAIT_LOCK));

  logic [SLOT_BITS-1:0] next_window;

  always_comb begin
    next_window = m_slot;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (SLOT_MASK[slot] && (SLOT_BITS'(slot) > m_slot)) begin
        next_window = SLOT_BITS'(slot);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reset_model) begin
      m_slot <= SLOT_BITS'(FIRST_SLOT);
      m_seg  <= '0;
      m_step <= '0;
      m_done <= 1'b0;
      m_stop <= 1'b0;
      m_win  <= 1'b0;
      w_any  <= 1'b0;
      w_slot <= '0;
      w_first_pos <= '0;
      w_first_step <= '0;
      w_count <= 16'd1;
      w_points <= POINTS_W'(1);
      w_last <= 1'b0;
      w_repeats <= '0;
    end else begin
      if (demod.dump) begin
        m_step <= m_step + 1'b1;
      end
      if (take) begin
        m_win        <= 1'b1;
        m_seg        <= '0;
        m_step       <= '0;
        w_any        <= 1'b1;
        w_slot       <= win_data.slot;
        w_first_pos  <= win_data.first_pos;
        w_first_step <= win_data.first_step;
        w_count      <= clip_count(win_data);
        w_points     <= win_data.points;
        w_last       <= win_data.last;
        w_repeats    <= win_data.repeats_log2;
      end
      if (release_verdict) begin
        m_step <= '0;
        if (!m_last_seg) begin
          m_seg <= m_seg + 1'b1;
        end else if (m_win) begin
          m_seg <= '0;
          m_win <= 1'b0;
        end else if (!m_last_window) begin
          m_seg  <= '0;
          m_slot <= next_window;
        end else begin
          m_done <= 1'b1;
        end
      end else if (measure_verdict) begin
        m_step <= '0;
      end else if (verdict_ack) begin
        m_stop <= 1'b1;
      end
    end
  end

  // FOLLOWED POINT
  // One point of the sweep, chosen freely at the start of the job, or with
  // WINDOWS one point of a re-search window chosen freely when it is taken.
  // It is measured when the model's step reaches it, and its dumped point is
  // the one of its slot from that dump. The first verdict after it decides
  // it.
  typedef enum logic [2:0] {
    X_WAIT,      // not measured, or to be measured again
    X_DUMPED,    // its dump is taken, its point not yet arrived
    X_MEASURED,  // its point arrived, the verdict is open
    X_RELEASED,  // released, not yet left
    X_LEFT,      // left on the point stream
    X_STOPPED    // its segment got a stopping verdict
  } x_state_e;

  logic accept;
  logic is_x;
  logic before_x;  // the point comes before the followed one in sweep order
  logic ended;

  x_state_e             x_state;
  logic [ SLOT_W-1:0]   x_slot;
  logic [ SLOT_W-1:0]   x_pos;
  logic [ STEP_W-1:0]   x_step;
  logic [ TOKEN_W-1:0]  x_token;
  logic [          2:0] x_flags;  // adc_over, dac_clip and gap of its latest measurement
  logic                 x_twice;  // measured more than once
  logic                 x_flagged;
  logic                 x_lock;  // a WAIT_LOCK verdict on its segment
  logic                 x_low;  // lo_locked low while its segment was measured
  logic                 seg_low;  // lo_locked low since the last release verdict
  logic                 x_dump;
  logic                 x_point;
  logic                 x_valid;  // a point is followed
  logic                 x_take;  // the taken window holds the followed point
  logic [         15:0] x_idx;  // its index in its window
  logic [         15:0] x_count;  // points of its window
  logic [ SLOT_W-1:0]   x_first_pos;
  logic [ STEP_W-1:0]   x_first_step;
  logic                 x_w_last;
  logic                 xm;  // its window is measured or set up
  logic [          3:0] x_ahead;  // units on the stream before its window
  logic [         15:0] xo_idx;  // points of its window that have left
  logic                 x_win_done;  // its window has left
  logic                 x_out;  // the point on the stream belongs to its window

  // UNITS ON THE POINT STREAM
  // The job's own sweep ends with sweep_last and each window with last.
  logic       o_own;  // the own sweep has not all left
  logic [3:0] w_pending;  // taken windows that have not all left
  logic       unit_end;

  assign unit_end = accept && (o_own ? points.data.sweep_last : points.data.last);
  assign x_take = WINDOWS && take && pick_window && !x_valid;
  assign x_out = x_valid && WINDOWS && (x_ahead == '0) && !x_win_done;

  always_ff @(posedge clk) begin
    if (reset_model) begin
      o_own     <= 1'b1;
      w_pending <= '0;
    end else begin
      if (accept && o_own && points.data.sweep_last) begin
        o_own <= 1'b0;
      end
      w_pending <= w_pending + 4'(take) - 4'(unit_end && !o_own);
    end
  end

  always_ff @(posedge clk) begin
    if (reset_model) begin
      x_valid      <= !WINDOWS;
      x_idx        <= '0;
      x_count      <= 16'd1;
      x_first_pos  <= '0;
      x_first_step <= '0;
      x_w_last     <= 1'b0;
      xm           <= 1'b0;
      x_ahead      <= '0;
      xo_idx       <= '0;
      x_win_done   <= 1'b0;
    end else if (x_take) begin
      x_valid      <= 1'b1;
      x_idx        <= 16'(pick_index);
      x_count      <= clip_count(win_data);
      x_first_pos  <= win_data.first_pos;
      x_first_step <= win_data.first_step;
      x_w_last     <= win_data.last;
      xm           <= 1'b1;
      x_ahead      <= w_pending + 4'(o_own) - 4'(unit_end);
    end else begin
      if (xm && m_win && m_last_seg && release_verdict) begin
        xm <= 1'b0;
      end
      if (x_valid && unit_end && (x_ahead != '0)) begin
        x_ahead <= x_ahead - 1'b1;
      end
      if (accept && x_out) begin
        xo_idx <= xo_idx + 1'b1;
        if (points.data.last) begin
          x_win_done <= 1'b1;
        end
      end
    end
  end

  // The chosen point must lie in the sweep or its window
  always_comb begin
    if (!first_cycle && x_take) begin
      assume (16'(pick_index) < clip_count(win_data));
    end
    if (!WINDOWS && !first_cycle && start) begin
      assume (pick_step < STEP_W'(POINTS));
      if (TRACK) begin
        assume (pick_pos == '0);
        assume (pick_slot < SLOT_W'(NUM_SLOTS));
        assume (SLOT_MASK[pick_slot[SLOT_BITS-1:0]]);
      end else if (K == 1) begin
        assume (pick_pos == '0);
        assume (pick_slot == SLOT_W'(FIRST_SLOT));
      end else begin
        // a comb of the lowest K slots
        assume (pick_pos < SLOT_W'(K));
        assume (pick_slot == pick_pos);
      end
    end
  end

  assign x_dump = WINDOWS ?
      (demod.dump && xm && m_win && !m_stop && (m_seg == SEG_INDEX_W'(x_idx >> ROW_BITS)) &&
       (m_step == 5'(x_idx[ROW_BITS-1:0]))) :
      (demod.dump && !m_done && !m_stop && (m_seg == SEG_INDEX_W'(x_step >> ROW_BITS)) &&
       (m_step == 5'(x_step[ROW_BITS-1:0])) && (!TRACK || (SLOT_W'(m_slot) == x_slot)));
  assign x_point = dump.valid && (dump.data.slot == x_slot);

  always_ff @(posedge clk) begin
    if (reset_model) begin
      x_state       <= X_WAIT;
      x_slot        <= pick_slot;
      x_pos         <= pick_pos;
      x_step        <= pick_step;
      x_token       <= '0;
      x_flags       <= '0;
      x_twice       <= 1'b0;
      x_flagged     <= 1'b0;
      x_lock        <= 1'b0;
      x_low         <= 1'b0;
      seg_low       <= 1'b0;
    end else begin
      if (release_verdict) begin
        seg_low <= 1'b0;
      end else if (!lo_locked) begin
        seg_low <= 1'b1;
      end
      if (x_take) begin
        x_slot <= win_data.slot;
        x_pos  <= '0;
        x_step <= '0;
      end
      if (x_dump) begin
        x_state <= X_DUMPED;
      end else if ((x_state == X_DUMPED) && x_point) begin
        x_state <= X_MEASURED;
        x_token <= dump.data.word.mant_i[TOKEN_W-1:0];
        x_flags <= {dump.data.word.flags.adc_over, dump.data.word.flags.dac_clip,
                    dump.data.word.flags.gap};
      end else if ((x_state == X_MEASURED) && verdict_ack) begin
        if (release_verdict) begin
          x_state   <= X_RELEASED;
          x_flagged <= (verdict_value != VERDICT_RELEASE);
          x_low     <= seg_low || !lo_locked;
        end else if (measure_verdict) begin
          x_state <= X_WAIT;
          x_twice <= 1'b1;
          if (verdict_value == VERDICT_WAIT_LOCK) begin
            x_lock <= 1'b1;
          end
        end else begin
          x_state <= X_STOPPED;
        end
      end else if ((x_state == X_RELEASED) && accept && is_x) begin
        x_state <= X_LEFT;
      end
    end
  end

  // POINT STREAM
  assign accept = points.valid && points.ready;
  assign is_x = WINDOWS ? (x_out && (xo_idx == x_idx)) :
      ((points.data.slot == x_slot) && (points.data.slot_pos == x_pos) &&
       (points.data.step == x_step));
  assign before_x = TRACK ?
      ((points.data.slot < x_slot) ||
       ((points.data.slot == x_slot) && (points.data.step < x_step))) :
      ((points.data.step < x_step) ||
       ((points.data.step == x_step) && (points.data.slot_pos < x_pos)));

  // ended: the point that ends the sweep or the pass has left, and no
  // window was taken since; taken: a window was taken before that end
  logic taken;

  always_ff @(posedge clk) begin
    if (reset_model) begin
      ended <= 1'b0;
      taken <= 1'b0;
    end else if (accept && points.data.sweep_last) begin
      ended <= !(taken || take);
      taken <= 1'b0;
    end else if (take) begin
      ended <= 1'b0;
      taken <= 1'b1;
    end
  end

  // PROPERTIES
  logic checking;
  logic in_sweep;  // the point's slot, position and step belong to the sweep

  assign checking = !first_cycle && rst_n && !halt;

  always_comb begin
    if (TRACK) begin
      in_sweep = (points.data.slot < SLOT_W'(NUM_SLOTS)) &&
          SLOT_MASK[points.data.slot[SLOT_BITS-1:0]] && (points.data.slot_pos == '0);
    end else begin
      in_sweep = (points.data.slot_pos < SLOT_W'(K)) &&
          (points.data.slot == ((K == 1) ? SLOT_W'(FIRST_SLOT) : points.data.slot_pos));
    end
    in_sweep = in_sweep && (points.data.step < STEP_W'(POINTS));
  end

  always_comb begin
    if (GOAL == 0 && checking) begin
      // the demodulator is never asked for a dump while it still sends one
      assert (!(demod.dump && demod.busy));
      // a verdict comes only after the followed point's dumped point arrived
      assert (!(verdict_ack && (x_state == X_DUMPED)));
      // the verdict request names the segment being measured, after all its steps
      assert (!verdict.req || (verdict.seg.index == m_seg));
      assert (!verdict.req || (m_step == m_seg_steps));
      // no more steps are measured than the segment holds, and none after the end
      assert (!demod.dump || ((!m_done || m_win) && !m_stop && (m_step < m_seg_steps)));
      // nothing is offered after the point that ends the sweep or the pass,
      // until a window is taken
      if (!WINDOWS) begin
        assert (!(ended && points.valid));
      end
    end
    if (GOAL == 0 && checking && accept && o_own) begin
      assert (in_sweep);
      // last and sweep_last fall where the sweep shape puts them
      assert (points.data.last == (points.data.step == STEP_W'(POINTS - 1)));
      assert (points.data.sweep_last == (points.data.last &&
          (TRACK ? (points.data.slot == SLOT_W'(TOP_SLOT)) :
                   (points.data.slot_pos == SLOT_W'(K - 1)))));
      // points leave in sweep order: every point before the followed one
      // leaves before it, and every point after it leaves after it
      if (!WINDOWS) begin
        assert (!before_x || (x_state != X_LEFT));
        assert (before_x || is_x || (x_state == X_LEFT));
      end
    end
    if (GOAL == 0 && checking && accept && !o_own) begin
      // after the own sweep every point belongs to a taken window
      assert (w_pending != '0);
    end
    if (GOAL == 0 && checking && accept && x_out) begin
      // the followed point's window leaves whole and in order: its points
      // walk the grid from its first point, with last on its final point
      assert (xo_idx < x_count);
      assert (points.data.slot == x_slot);
      assert ({points.data.slot_pos, points.data.step} == walk(x_first_pos, x_first_step, xo_idx));
      assert (points.data.last == (xo_idx == x_count - 1'b1));
      assert (points.data.sweep_last == (points.data.last && x_w_last));
    end
    if (GOAL == 0 && checking && accept) begin
      // the followed point leaves once, released, with its latest measurement
      if (is_x) begin
        assert (x_state == X_RELEASED);
        assert (points.data.word.mant_i[TOKEN_W-1:0] == x_token);
        assert ({points.data.word.flags.adc_over, points.data.word.flags.dac_clip,
                 points.data.word.flags.gap} == x_flags);
        assert (points.data.word.flags.retried == x_twice);
        assert (points.data.word.flags.flagged == x_flagged);
        assert (!x_lock || points.data.word.flags.unlock);
        assert (!points.data.word.flags.unlock || x_low || x_lock);
      end
    end
  end

  // ORDER REFERENCE
  // Points are numbered in sweep order: window (track slot) major, then
  // step, then comb position.
  localparam int unsigned ROWK = K;
  localparam int unsigned OWN_WINDOWS = TRACK ? $countones(SLOT_MASK) : 1;
  localparam int unsigned NSEG = LAST_SEG + 1;
  localparam int unsigned TOTAL_SEG = OWN_WINDOWS * NSEG;
  localparam int unsigned TOTAL = OWN_WINDOWS * POINTS * ROWK;
  localparam int unsigned LIN_W = 16;

  typedef logic [LIN_W-1:0] lin_t;

  function automatic lin_t lin_of(logic [SLOT_W-1:0] slot, logic [SLOT_W-1:0] pos,
                                  logic [STEP_W-1:0] step);
    if (TRACK) return lin_t'(slot) * lin_t'(POINTS) + lin_t'(step);
    return lin_t'(step) * lin_t'(ROWK) + lin_t'(pos);
  endfunction

  // slot, position and step lie in the sweep
  function automatic logic id_ok(logic [SLOT_W-1:0] slot, logic [SLOT_W-1:0] pos,
                                 logic [STEP_W-1:0] step);
    logic ok;
    if (TRACK) begin
      ok = (slot < SLOT_W'(NUM_SLOTS)) && SLOT_MASK[slot[SLOT_BITS-1:0]] && (pos == '0);
    end else begin
      ok = (pos < SLOT_W'(ROWK)) && (slot == ((ROWK == 1) ? SLOT_W'(FIRST_SLOT) : pos));
    end
    return ok && (step < STEP_W'(POINTS));
  endfunction

  // last and sweep_last as the sweep shape puts them
  function automatic logic ends_ok(point_t point);
    return (point.last == (point.step == STEP_W'(POINTS - 1))) &&
        (point.sweep_last == (point.last && (TRACK ? (point.slot == SLOT_W'(TOP_SLOT)) :
                                                     (point.slot_pos == SLOT_W'(ROWK - 1)))));
  endfunction

  // first point of a segment, numbered over the windows
  function automatic lin_t first_lin(lin_t sn);
    return ((sn / lin_t'(NSEG)) * lin_t'(POINTS) + (sn % lin_t'(NSEG)) * lin_t'(SEGMENT_STEPS)) *
        lin_t'(ROWK);
  endfunction

  function automatic logic [4:0] seg_len(logic [SEG_INDEX_W-1:0] index);
    return (index == SEG_INDEX_W'(LAST_SEG)) ? 5'(LAST_STEPS) : 5'(SEGMENT_STEPS);
  endfunction

  lin_t h_next;  // number of the next point of the own sweep to leave

  always_ff @(posedge clk) begin
    if (reset_model) begin
      h_next <= '0;
    end else if (accept && o_own) begin
      h_next <= h_next + 1'b1;
    end
  end

  always_comb begin
    if (GOAL == 0 && checking && accept && o_own) begin
      // every point leaves in sweep order, once
      assert (lin_of(points.data.slot, points.data.slot_pos, points.data.step) == h_next);
    end
  end

  // INDUCTION INVARIANTS
  // The unit's state as the model and the followed point see it. They make
  // the properties above inductive.
  localparam int unsigned D_CYCLES = (DWELL / LANES);
  localparam int unsigned S_CYCLES = (D_CYCLES < MIN_STEP_CYCLES) ?
      ((SETTLE > MIN_STEP_CYCLES - D_CYCLES) ? SETTLE : MIN_STEP_CYCLES - D_CYCLES) : SETTLE;
  localparam logic [NUM_SLOTS-1:0] MEAS_SLOTS = (TRACK || COMB) ? NUM_SLOTS'(SLOT_MASK) :
      NUM_SLOTS'(1) << FIRST_SLOT;

  // segment states
  localparam logic [3:0] S_IDLE = 4'd0, S_SETUP = 4'd1, S_WAIT_BANK = 4'd2, S_NEXT_STEP = 4'd3,
      S_STEP = 4'd4, S_COLLECT = 4'd5, S_VERDICT = 4'd6, S_WAIT_LOCK = 4'd7, S_RELEASE = 4'd8,
      S_FINISH = 4'd9, S_STOP = 4'd10;

  logic [3:0] seg_state;
  logic [2:0] setup_state;
  logic [1:0] timer_state;
  logic [15:0] timer_count;
  logic [SEG_INDEX_W-1:0] seg_index;
  logic [4:0] step_in_seg;
  logic [SLOT_W-1:0] window_slot;
  logic wr_bank;
  logic [1:0] full;
  logic rd_bank;
  logic [3:0] drain_row;
  logic [SLOT_W-1:0] drain_pos;
  logic pipe_valid;
  logic pipe_bank;
  point_t pipe_point;
  logic [2:0] fifo_count;
  logic [1:0] fifo_rd;
  logic [1:0] fifo_wr;
  logic [4:0] rows_written;
  logic [SLOT_W:0] beats_in_row;
  logic meas;
  logic model_busy;
  logic [2:0] model_left;  // cycles until the dump model is idle
  logic [2:0] beats_left;  // points of the row still to arrive
  logic [1:0] x_flight;
  point_t fifo_entry[4];  // entry i from the head of the output FIFO
  logic [3:0] fifo_own;  // the entry belongs to the job's own sweep

  assign seg_state = 4'(u_dut.u_segment.state);
  assign setup_state = 3'(u_dut.u_setup.state);
  assign timer_state = 2'(u_dut.u_timer.state);
  assign timer_count = u_dut.u_timer.count;
  assign seg_index = u_dut.u_segment.seg_index;
  assign step_in_seg = u_dut.u_segment.step_in_seg;
  assign window_slot = u_dut.u_segment.window_slot;
  assign wr_bank = u_dut.u_segment.wr_bank;
  assign full = u_dut.u_buffer.full;
  assign rd_bank = u_dut.u_buffer.rd_bank;
  assign drain_row = u_dut.u_buffer.row;
  assign drain_pos = u_dut.u_buffer.pos;
  assign pipe_valid = u_dut.u_buffer.pipe_valid;
  assign pipe_bank = u_dut.u_buffer.pipe_bank;
  assign pipe_point = u_dut.u_buffer.pipe_point;
  assign fifo_count = u_dut.u_release.u_fifo.count;
  assign fifo_rd = u_dut.u_release.u_fifo.rd_ptr;
  assign fifo_wr = u_dut.u_release.u_fifo.wr_ptr;
  assign rows_written = u_dut.u_buffer.rows_written;
  assign beats_in_row = u_dut.u_buffer.beats_in_row;
  assign meas = (seg_state == S_NEXT_STEP) || (seg_state == S_STEP) || (seg_state == S_COLLECT) ||
      (seg_state == S_VERDICT);
  assign model_busy = demod.busy;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      fifo_entry[i] = point_t'(u_dut.u_release.u_fifo.mem[2'(fifo_rd + 2'(i))]);
      fifo_own[i] = (h_next + lin_t'(i) < lin_t'(TOTAL));
    end
  end

  always_comb begin
    beats_left = 3'(stage_valid) + 3'(dump.valid);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      beats_left = beats_left + 3'(pending[slot]);
    end
    if (pending != '0) begin
      model_left = beats_left - 3'(stage_valid) - 3'(dump.valid) + 3'd2;
    end else if (stage_valid) begin
      model_left = 3'd2;
    end else begin
      model_left = 3'(dump.valid);
    end
  end

  // segment numbers: sn of the unit's current segment, and of each bank
  lin_t sn_dut;
  lin_t sn_model;
  lin_t next_release_sn;
  lin_t rel_lin;
  lin_t issued_lin;
  lin_t issued_own;  // number of the next own point to leave the banks
  lin_t [1:0] sn_bank;

  always_comb begin
    sn_dut = TRACK ? lin_t'(window_slot) * lin_t'(NSEG) + lin_t'(seg_index) : lin_t'(seg_index);
    sn_model = m_done ? lin_t'(TOTAL_SEG) :
        (TRACK ? lin_t'(m_slot) * lin_t'(NSEG) + lin_t'(m_seg) : lin_t'(m_seg));
    next_release_sn = (seg_state == S_FINISH) ? lin_t'(TOTAL_SEG) : sn_dut;
    rel_lin = (next_release_sn == lin_t'(TOTAL_SEG)) ? lin_t'(TOTAL) : first_lin(next_release_sn);
    for (int b = 0; b < 2; b++) begin
      sn_bank[b] = TRACK ? lin_t'(u_dut.u_buffer.bank_slot[b]) * lin_t'(NSEG) +
          lin_t'(u_dut.u_buffer.bank_index[b]) : lin_t'(u_dut.u_buffer.bank_index[b]);
    end
    issued_lin = !full[rd_bank] ? rel_lin :
        first_lin(sn_bank[rd_bank]) + lin_t'(drain_row) * lin_t'(ROWK) + lin_t'(drain_pos);
    issued_own = full[rd_bank] ?
        (u_dut.u_buffer.bank_window[rd_bank] ? lin_t'(TOTAL) : issued_lin) :
        (w_any ? lin_t'(TOTAL) : rel_lin);
  end

  // the segment being measured, and the latest released one
  logic [4:0] cur_len;
  logic       latest;
  logic       latest_end;

  assign cur_len = w_any ? ((seg_index == w_last_seg) ? w_last_steps : 5'(SEGMENT_STEPS)) :
      seg_len(seg_index);
  assign latest = full[!rd_bank] ? !rd_bank : rd_bank;
  assign latest_end = u_dut.u_buffer.bank_window[latest] ? u_dut.u_buffer.bank_window_end[latest] :
      u_dut.u_buffer.bank_final[latest];

  // the followed point
  lin_t x_lin;
  lin_t x_sn;
  logic [ROW_BITS-1:0] x_off;
  logic x_bank;
  logic [ROW_BITS+SLOT_BITS-1:0] x_addr;
  point_word_t x_ram;
  point_word_t x_fifo_word;
  logic [1:0] x_fifo_index;
  logic x_word_ok;  // the stored word of the followed point in its bank
  logic x_fifo_ok;
  logic x_pipe_ok;

  assign x_lin = lin_of(x_slot, x_pos, x_step);
  assign x_sn = TRACK ? lin_t'(x_slot) * lin_t'(NSEG) + lin_t'(x_step >> ROW_BITS) :
      lin_t'(x_step >> ROW_BITS);
  assign x_off = x_step[ROW_BITS-1:0];
  assign x_addr = {x_off, x_slot[SLOT_BITS-1:0]};
  assign x_flight = 2'(pending[x_slot[SLOT_BITS-1:0]]) +
      2'(stage_valid && (SLOT_W'(stage_slot) == x_slot)) +
      2'(dump.valid && (dump.data.slot == x_slot));

  function automatic logic word_ok(point_word_t word);
    return (word.mant_i[TOKEN_W-1:0] == x_token) &&
        ({word.flags.adc_over, word.flags.dac_clip, word.flags.gap} == x_flags);
  endfunction

  // the demodulator sets none of the sequencer's marks
  function automatic logic stored_ok(point_word_t word);
    return word_ok(word) && !word.flags.retried && !word.flags.flagged && !word.flags.unlock;
  endfunction

  function automatic logic marks_ok(logic retried, logic flagged, logic unlock);
    return (retried == x_twice) && (flagged == x_flagged) && (!x_lock || unlock) &&
        (!unlock || x_low || x_lock);
  endfunction

  always_comb begin
    x_bank = (full[rd_bank] && (sn_bank[rd_bank] == x_sn)) ? rd_bank :
        (full[!rd_bank] && (sn_bank[!rd_bank] == x_sn)) ? !rd_bank : wr_bank;
    x_ram = x_bank ? point_word_t'(u_dut.u_buffer.g_bank[1].u_ram.g_flops.mem[x_addr]) :
        point_word_t'(u_dut.u_buffer.g_bank[0].u_ram.g_flops.mem[x_addr]);
    x_fifo_index = 2'(x_lin - h_next);
    x_fifo_word = point_t'(u_dut.u_release.u_fifo.mem[2'(fifo_rd + x_fifo_index)]).word;
    x_word_ok = stored_ok(x_ram);
    x_fifo_ok = word_ok(x_fifo_word) && marks_ok(x_fifo_word.flags.retried,
        x_fifo_word.flags.flagged, x_fifo_word.flags.unlock);
    x_pipe_ok = stored_ok(point_word_t'(u_dut.u_buffer.rdata[pipe_bank])) &&
        marks_ok(pipe_point.word.flags.retried, pipe_point.word.flags.flagged,
                 pipe_point.word.flags.unlock);
  end

  logic inv_on;

  assign inv_on = INVARIANTS && !first_cycle;

  always_comb begin
    if (GOAL == 0 && inv_on) begin
      // job idle: everything reset
      if (!active) begin
        assert (seg_state == S_IDLE && setup_state == 3'd0 && timer_state == 2'd0);
        assert (full == '0 && fifo_count == '0 && !pipe_valid && rd_bank == 1'b0);
        assert (fifo_rd == '0 && fifo_wr == '0 && drain_row == '0 && drain_pos == '0);
        assert (!model_busy && !u_dut.u_setup.done);
        assert (x_state == X_WAIT && !x_twice && !x_flagged && !x_lock);
        assert (h_next == '0 && !ended && m_seg == '0 && m_step == '0 && !m_done && !m_stop);
        assert (m_slot == SLOT_BITS'(FIRST_SLOT));
        assert (!m_win && !w_any && w_pending == '0 && o_own && !taken);
        assert (x_valid == !WINDOWS && !xm && x_ahead == '0 && xo_idx == '0 && !x_win_done);
        assert (!u_dut.u_window.windows_on && u_dut.u_window.state == '0);
      end else begin
        assert (seg_state != S_IDLE);
      end
      assert (seg_state <= S_STOP && setup_state <= 3'd4);
      assert (x_state <= X_STOPPED);
      if (!WINDOWS) begin
        assert ((x_state == X_LEFT) == (x_lin < h_next));
        assert (x_valid && !w_any);
      end
      // harness bookkeeping
      assert (o_own == (h_next < lin_t'(TOTAL)));
      assert (h_next <= lin_t'(TOTAL));
      assert (!taken || w_any);
      assert (!m_win || (w_any && m_done));
      assert (w_any || (!m_win && w_pending == '0));
      assert (w_any == u_dut.u_window.windows_on);
      assert (w_any || u_dut.u_window.state == '0);
      if (!x_valid) begin
        assert (x_state == X_WAIT && !x_twice && !x_flagged && !x_lock && !xm && !x_win_done);
        assert (x_ahead == '0 && xo_idx == '0);
      end
      assert (!u_dut.u_setup.error);

      // SETUP
      if (seg_state == S_SETUP) begin
        assert ((setup_state == 3'd1) || (setup_state == 3'd2) || (setup_state == 3'd3) ||
                ((setup_state == 3'd4) && u_dut.u_setup.done));
        assert (seg_index == '0 && window_slot == '0 && wr_bank == 1'b0);
        assert (m_seg == '0 && m_step == '0 && !m_done && !m_stop);
        assert (m_slot == SLOT_BITS'(FIRST_SLOT));
        assert (full == '0 && fifo_count == '0 && !pipe_valid && rd_bank == 1'b0);
        assert (drain_row == '0 && drain_pos == '0 && timer_state == '0 && !model_busy);
        assert (fifo_wr == fifo_rd);
        assert (x_state == X_WAIT && !x_twice && !x_flagged && !x_lock);
        assert (h_next == '0 && !ended && !w_any && !taken);
      end
      if (seg_state != S_IDLE && seg_state != S_SETUP) begin
        assert (setup_state == 3'd4 && !u_dut.u_setup.done);
      end
      assert (!u_dut.u_setup.done || setup_state == 3'd4);
      if (setup_state == 3'd1) begin
        assert (u_dut.u_setup.count <= 4'd10);
        assert (u_dut.u_setup.pos_acc == '0);
        assert (u_dut.u_setup.total_points == '0);
        // shift and add of P * step, one bit of P a cycle
        assert (u_dut.u_setup.points_shift == POINTS_W'(POINTS) >> u_dut.u_setup.count);
        assert (u_dut.u_setup.step_shift == desc.step << u_dut.u_setup.count);
        assert (u_dut.u_setup.span == (desc.step * 32'(POINTS & ((1 << u_dut.u_setup.count) - 1))));
      end
      if (setup_state == 3'd2) begin
        assert (u_dut.u_setup.count < 4'(NUM_SLOTS));
        // the measured slots are the lowest ones, so position j is slot j
        assert (u_dut.u_setup.pos_acc == ((u_dut.u_setup.count < 4'($countones(MEAS_SLOTS))) ?
                                          SLOT_W'(u_dut.u_setup.count) :
                                          SLOT_W'($countones(MEAS_SLOTS))));
        assert (u_dut.u_setup.total_points == 16'(POINTS) * 16'(u_dut.u_setup.pos_acc));
        for (int j = 0; j < NUM_SLOTS; j++) begin
          if (SLOT_W'(j) < u_dut.u_setup.pos_acc) begin
            assert (u_dut.u_setup.pos_slot[j] == SLOT_W'(j));
          end
        end
      end
      if (setup_state != 3'd0) begin
        assert (u_dut.u_setup.track == TRACK);
        assert (u_dut.u_setup.slots == MEAS_SLOTS);
      end
      if (setup_state >= 3'd2) begin
        assert (u_dut.u_setup.span == desc.step * 32'(POINTS));
        assert (u_dut.u_setup.slot_count == (SLOT_W + 1)'(ROWK));
        assert (u_dut.u_setup.dwell_cycles == 16'(D_CYCLES));
        assert (u_dut.u_setup.last_segment == SEG_INDEX_W'(LAST_SEG));
        assert (u_dut.u_setup.last_steps == 5'(LAST_STEPS));
      end
      if (setup_state >= 3'd3) begin
        assert (u_dut.u_setup.settle_cycles == SETTLE_W'(S_CYCLES));
        assert (u_dut.u_setup.total_points == 16'(POINTS * $countones(MEAS_SLOTS)));
        for (int j = 0; j < $countones(MEAS_SLOTS); j++) begin
          assert (u_dut.u_setup.pos_slot[j] == SLOT_W'(j));
        end
      end

      // STEP TIMER AND DUMP MODEL
      assert ((seg_state == S_STEP) == (timer_state != 2'd0));
      if (timer_state == 2'd2) begin
        assert (timer_count < (w_any ? u_dut.u_window.dwell_cycles : 16'(D_CYCLES)));
      end
      if (timer_state == 2'd1) begin
        assert (timer_count < (w_any ? 16'(u_dut.u_window.settle_cycles) : 16'(S_CYCLES)));
      end
      if (model_busy) begin
        assert ((timer_state == 2'd0) || (timer_state == 2'd1) ||
                ((timer_state == 2'd2) && (timer_count + 16'd1 >= 16'(model_left))));
        assert ((seg_state == S_NEXT_STEP) || (seg_state == S_STEP) || (seg_state == S_COLLECT));
        assert (step_in_seg != '0);
        assert (rows_written == step_in_seg - 1'b1);
        assert (beats_in_row + (SLOT_W + 1)'(beats_left) == (w_any ? (SLOT_W + 1)'(1) :
                                                                   (SLOT_W + 1)'(ROWK)));
        assert (beats_left != '0);
      end
      assert (w_any || (pending & ~MEAS_SLOTS) == '0);
      if (TRACK || w_any) begin
        assert (pending == '0 || pending == (NUM_SLOTS'(1) << window_slot));
        assert (!stage_valid || (SLOT_W'(stage_slot) == window_slot));
        assert (!dump.valid || (dump.data.slot == window_slot));
      end else begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (pending[slot]) begin
            assert (!stage_valid || (SLOT_BITS'(slot) > stage_slot));
            assert (!dump.valid || (SLOT_W'(slot) > dump.data.slot));
          end
        end
        assert (!stage_valid || MEAS_SLOTS[stage_slot]);
        assert (!dump.valid || (dump.data.slot < SLOT_W'(NUM_SLOTS) &&
                                MEAS_SLOTS[dump.data.slot[SLOT_BITS-1:0]]));
        assert (!(stage_valid && dump.valid) || (SLOT_W'(stage_slot) > dump.data.slot));
        // the points of a row arrive in slot order, and those before have arrived
        if (ROWK > 1 && !w_any) begin
          assert (!dump.valid || (beats_in_row == (SLOT_W + 1)'(dump.data.slot)));
          assert (dump.valid || !stage_valid || (beats_in_row == (SLOT_W + 1)'(stage_slot)));
          for (int slot = 0; slot < NUM_SLOTS; slot++) begin
            assert (!model_busy || pending[slot] == ((slot < ROWK) &&
                    ((SLOT_W + 1)'(slot) >= beats_in_row + (SLOT_W + 1)'(dump.valid) +
                                            (SLOT_W + 1)'(stage_valid))));
          end
        end
      end
      assert (dump.data.word.flags.retried == 1'b0 && dump.data.word.flags.flagged == 1'b0);
      assert (dump.data.word.flags.unlock == 1'b0);
      if (meas && !model_busy) begin
        assert (rows_written == step_in_seg && beats_in_row == '0);
      end
      assert (beats_in_row < (w_any ? (SLOT_W + 1)'(1) : (SLOT_W + 1)'(ROWK)));
      assert (model_busy || beats_in_row == '0);

      // SEGMENT STATE AND MODEL
      if (seg_state != S_IDLE && seg_state != S_SETUP && w_any) begin
        assert (window_slot < SLOT_W'(NUM_SLOTS));
        assert (m_done);
        assert (m_stop == (seg_state == S_STOP));
      end
      if (seg_state != S_IDLE && seg_state != S_SETUP && !w_any) begin
        assert (seg_index <= SEG_INDEX_W'(LAST_SEG));
        assert (window_slot < SLOT_W'(NUM_SLOTS));
        assert (TRACK || window_slot == '0);
        assert ((seg_state != S_FINISH) || m_done);
        assert (!m_done || (seg_state == S_FINISH) || (seg_state == S_RELEASE));
        assert (m_stop == (seg_state == S_STOP));
        assert (m_seg <= SEG_INDEX_W'(LAST_SEG));
        if (seg_state == S_RELEASE) begin
          assert (sn_model == sn_dut + 1'b1);
        end else if (seg_state != S_FINISH) begin
          assert (sn_model == sn_dut);
        end else begin
          assert (sn_dut == lin_t'(TOTAL_SEG - 1));
        end
      end
      if (meas) begin
        assert (m_step == step_in_seg);
        assert (step_in_seg <= cur_len);
      end else if (seg_state != S_STOP) begin
        assert (m_step == '0);
      end
      if (seg_state == S_NEXT_STEP || seg_state == S_STEP) begin
        assert (step_in_seg < cur_len);
      end
      if (seg_state == S_COLLECT || seg_state == S_VERDICT) begin
        assert (step_in_seg == cur_len);
      end
      if (u_dut.u_segment.seg_unlock && (meas || seg_state == S_WAIT_LOCK)) begin
        assert (seg_low);
      end
      if (seg_state == S_SETUP || seg_state == S_WAIT_BANK || seg_state == S_FINISH) begin
        assert (!u_dut.u_segment.remeasured && !u_dut.u_segment.unlock_seen);
      end

      // BANKS
      assert (!full[!rd_bank] || full[rd_bank]);
      assert (wr_bank == (rd_bank ^ full[0] ^ full[1]));
      if (meas || seg_state == S_WAIT_LOCK || seg_state == S_RELEASE) begin
        assert (!full[wr_bank]);
      end
      for (int b = 0; b < 2; b++) begin
        if (full[b] && !u_dut.u_buffer.bank_window[b]) begin
          assert (u_dut.u_buffer.bank_index[b] <= SEG_INDEX_W'(LAST_SEG));
          assert (u_dut.u_buffer.bank_steps[b] == seg_len(u_dut.u_buffer.bank_index[b]));
          assert (u_dut.u_buffer.bank_slot[b] < SLOT_W'(NUM_SLOTS));
          assert (TRACK || u_dut.u_buffer.bank_slot[b] == '0);
          assert (u_dut.u_buffer.bank_final[b] == (sn_bank[b] == lin_t'(TOTAL_SEG - 1)));
        end
        if (full[b] && u_dut.u_buffer.bank_window[b]) begin
          assert (w_any);
          assert (u_dut.u_buffer.bank_steps[b] != '0);
          assert (u_dut.u_buffer.bank_steps[b] <= 5'(SEGMENT_STEPS));
          assert (u_dut.u_buffer.bank_window_end[b] || u_dut.u_buffer.bank_steps[b] ==
                  5'(SEGMENT_STEPS));
          assert (!u_dut.u_buffer.bank_final[b] || u_dut.u_buffer.bank_window_end[b]);
          assert (u_dut.u_buffer.bank_window_first[b] == (u_dut.u_buffer.bank_index[b] == '0));
          assert (u_dut.u_buffer.bank_slot[b] < SLOT_W'(NUM_SLOTS));
        end
        if (!w_any) begin
          assert (!u_dut.u_buffer.bank_window[b]);
        end
      end
      if (full[rd_bank]) begin
        assert (5'(drain_row) < u_dut.u_buffer.bank_steps[rd_bank]);
        assert (drain_pos < (u_dut.u_buffer.bank_window[rd_bank] ? SLOT_W'(1) : SLOT_W'(ROWK)));
        if (full[!rd_bank]) begin
          assert (!meas && seg_state != S_RELEASE && seg_state != S_WAIT_LOCK);
          if (!u_dut.u_buffer.bank_window[!rd_bank]) begin
            assert (!u_dut.u_buffer.bank_window[rd_bank]);
            assert (sn_bank[!rd_bank] == sn_bank[rd_bank] + 1'b1);
            assert (w_any ? (sn_bank[!rd_bank] == lin_t'(TOTAL_SEG - 1)) :
                            (next_release_sn == sn_bank[!rd_bank] + 1'b1));
          end else if (!u_dut.u_buffer.bank_window[rd_bank]) begin
            assert (sn_bank[rd_bank] == lin_t'(TOTAL_SEG - 1));
            assert (u_dut.u_buffer.bank_index[!rd_bank] == '0);
          end else begin
            assert (u_dut.u_buffer.bank_index[!rd_bank] ==
                    (u_dut.u_buffer.bank_window_end[rd_bank] ? '0 :
                     u_dut.u_buffer.bank_index[rd_bank] + 1'b1));
          end
        end else if (!u_dut.u_buffer.bank_window[rd_bank]) begin
          assert (w_any ? (sn_bank[rd_bank] == lin_t'(TOTAL_SEG - 1)) :
                          (next_release_sn == sn_bank[rd_bank] + 1'b1));
        end
      end else begin
        assert (drain_row == '0 && drain_pos == '0);
      end
      // the segment side goes on from the latest released segment
      if (w_any && (full != '0) && (meas || seg_state == S_WAIT_BANK || seg_state == S_WAIT_LOCK ||
                                    seg_state == S_RELEASE)) begin
        assert (seg_index == ((latest_end || !u_dut.u_buffer.bank_window[latest]) ? '0 :
                              u_dut.u_buffer.bank_index[latest] + 1'b1));
      end
      if (w_any && (full != '0) && (seg_state == S_FINISH)) begin
        assert (latest_end);
      end

      // POINTS ON THEIR WAY OUT
      assert (4'(fifo_count) + 4'(pipe_valid) <= 4'd4);
      assert (fifo_wr == 2'(fifo_rd + 2'(fifo_count)));
      if (issued_own < lin_t'(TOTAL) || !w_any) begin
        assert (h_next + lin_t'(fifo_count) + lin_t'(pipe_valid) == issued_own);
      end else begin
        assert (h_next + lin_t'(fifo_count) + lin_t'(pipe_valid) >= lin_t'(TOTAL));
      end
      if (!WINDOWS) begin
        assert (ended == (h_next == lin_t'(TOTAL)));
      end
      for (int i = 0; i < 4; i++) begin
        if (3'(i) < fifo_count && fifo_own[i]) begin
          assert (id_ok(fifo_entry[i].slot,
                        fifo_entry[i].slot_pos,
                        fifo_entry[i].step));
          assert (lin_of(fifo_entry[i].slot,
                         fifo_entry[i].slot_pos,
                         fifo_entry[i].step) ==
                  h_next + lin_t'(i));
          assert (ends_ok(fifo_entry[i]));
        end
      end
      if (pipe_valid) begin
        assert (pipe_point.word.mant_i == '0 && pipe_point.word.flags.adc_over == 1'b0);
        assert (pipe_point.word.flags.dac_clip == 1'b0 && pipe_point.word.flags.gap == 1'b0);
      end
      if (pipe_valid && (h_next + lin_t'(fifo_count) < lin_t'(TOTAL))) begin
        assert (id_ok(pipe_point.slot, pipe_point.slot_pos, pipe_point.step));
        assert (lin_of(pipe_point.slot, pipe_point.slot_pos, pipe_point.step) ==
                h_next + lin_t'(fifo_count));
        assert (ends_ok(pipe_point));
      end

      // THE FOLLOWED POINT
      if (active && !WINDOWS) begin
        assert (id_ok(x_slot, x_pos, x_step));
        if (x_lin < h_next) begin
          assert (x_state == X_LEFT);
        end else if (x_lin < h_next + lin_t'(fifo_count)) begin
          assert (x_state == X_RELEASED && x_fifo_ok);
        end else if (x_lin < issued_lin) begin
          assert (x_state == X_RELEASED && pipe_valid && x_pipe_ok);
        end else if (x_lin < rel_lin) begin
          assert (x_state == X_RELEASED && x_word_ok);
          assert (full[x_bank] && sn_bank[x_bank] == x_sn);
          assert (marks_ok(u_dut.u_buffer.bank_retried[x_bank], u_dut.u_buffer.bank_flagged[x_bank],
                           u_dut.u_buffer.bank_unlock[x_bank]));
        end else if (seg_state == S_STOP) begin
          assert (x_state == X_WAIT || x_state == X_STOPPED);
        end else if (x_sn == sn_dut && seg_state != S_SETUP) begin
          assert (x_bank == wr_bank);
          if (seg_state == S_WAIT_BANK) begin
            assert (x_state == X_WAIT && !x_twice && !x_flagged && !x_lock);
            assert (!u_dut.u_segment.remeasured && !u_dut.u_segment.unlock_seen);
          end else begin
            assert (u_dut.u_segment.remeasured == x_twice);
            assert (!x_lock || u_dut.u_segment.unlock_seen);
            assert (!u_dut.u_segment.unlock_seen || x_lock ||
                    ((seg_state == S_RELEASE) ? x_low : seg_low));
            assert (!x_flagged || seg_state == S_RELEASE);
          end
          if (seg_state == S_WAIT_LOCK) begin
            assert (x_state == X_WAIT && x_twice && x_lock);
          end
          if (seg_state == S_RELEASE) begin
            assert (x_state == X_RELEASED && x_word_ok);
            assert (x_flagged == u_dut.u_segment.release_flagged);
          end
          if (meas) begin
            if (5'(x_off) + 5'd1 < step_in_seg) begin
              assert (x_state == X_MEASURED && x_word_ok);
            end else if (5'(x_off) + 5'd1 == step_in_seg) begin
              if (x_flight != '0) begin
                assert (x_state == X_DUMPED);
              end else begin
                assert (x_state == X_MEASURED && x_word_ok);
              end
            end else begin
              assert (x_state == X_WAIT);
            end
          end
        end else begin
          assert (x_state == X_WAIT && !x_twice && !x_flagged && !x_lock);
        end
        if (x_state != X_DUMPED) begin
          assert (x_flight == '0 || x_sn != sn_dut || 5'(x_off) + 5'd1 != step_in_seg);
        end
      end
    end
  end


  // RE-SEARCH WINDOWS
  // Units on the way out: the own sweep ends with sweep_last and each window
  // with last. fifo_end_before, e_rd, e_nrd and e_cur count the unit ends
  // ahead of each FIFO entry, of each bank and of the segment side's open
  // unit. The followed window is the unit x_ahead ends behind the head.
  function automatic logic [15:0] win_settle(logic [15:0] dwell_w);
    return (dwell_w < 16'(MIN_STEP_CYCLES)) ?
        ((16'(SETTLE) > 16'(MIN_STEP_CYCLES) - dwell_w) ? 16'(SETTLE) :
         16'(MIN_STEP_CYCLES) - dwell_w) : 16'(SETTLE);
  endfunction

  logic [3:0] fifo_end_before [5];  // unit ends among the first i FIFO entries
  logic [15:0] fifo_x_before [5];  // points of the followed window among them
  logic [3:0] e_rd;  // unit ends before bank rd_bank
  logic [3:0] e_nrd;
  logic [3:0] e_cur;  // unit ends before the segment side's open unit
  logic pipe_own;
  logic pipe_end;
  logic [1:0] has_end;
  logic unit_open;  // the segment side has a unit not all released
  logic [15:0] out_n;  // points of the followed window that have left
  logic [15:0] n_next;  // the next point of the followed window to leave the banks
  logic [15:0] rel_n;  // points of the followed window released to the banks
  logic x_open;  // the followed window is the segment side's open unit
  logic [1:0] x_unit_bank;  // bank b holds points of the followed window
  logic [SEG_INDEX_W-1:0] x_last_seg;
  logic [ROW_BITS+SLOT_BITS-1:0] xw_addr;
  point_word_t xw_ram;
  logic xw_bank;

  function automatic logic item_end(point_t point, logic own);
    return own ? point.sweep_last : point.last;
  endfunction

  always_comb begin
    fifo_end_before[0] = '0;
    fifo_x_before[0] = '0;
    for (int i = 0; i < 4; i++) begin
      fifo_end_before[i+1] = fifo_end_before[i];
      fifo_x_before[i+1] = fifo_x_before[i];
      if (3'(i) < fifo_count) begin
        fifo_end_before[i+1] = fifo_end_before[i] + 4'(item_end(
            fifo_entry[i], fifo_own[i]));
        fifo_x_before[i+1] = fifo_x_before[i] + 16'(fifo_end_before[i] == x_ahead &&
            !fifo_own[i]);
      end
    end
    pipe_own = (h_next + lin_t'(fifo_count) < lin_t'(TOTAL));
    pipe_end = pipe_valid && item_end(pipe_point, pipe_own);
    for (int b = 0; b < 2; b++) begin
      has_end[b] = full[b] && (u_dut.u_buffer.bank_window[b] ? u_dut.u_buffer.bank_window_end[b] :
                               u_dut.u_buffer.bank_final[b]);
    end
    e_rd = fifo_end_before[4] + 4'(pipe_end);
    e_nrd = e_rd + 4'(has_end[rd_bank]);
    e_cur = e_nrd + 4'(has_end[!rd_bank]);
    unit_open = (seg_state != S_FINISH) || (u_dut.u_window.state != '0);
    out_n = x_win_done ? x_count : (x_ahead == '0) ? xo_idx : '0;
    x_unit_bank[0] = full[rd_bank] && u_dut.u_buffer.bank_window[rd_bank] && (e_rd == x_ahead);
    x_unit_bank[1] = full[!rd_bank] && u_dut.u_buffer.bank_window[!rd_bank] && (e_nrd == x_ahead);
    n_next = out_n + fifo_x_before[4] +
        16'(pipe_valid && !pipe_own && (fifo_end_before[4] == x_ahead));
    x_open = x_valid && !x_win_done && unit_open && (e_cur == x_ahead);
    rel_n = !x_open ? x_count : (seg_state == S_FINISH) ? '0 :
        16'(seg_index) * 16'(SEGMENT_STEPS);
    x_last_seg = SEG_INDEX_W'((x_count - 1'b1) >> ROW_BITS);
    xw_addr = {x_idx[ROW_BITS-1:0], x_slot[SLOT_BITS-1:0]};
    if (x_unit_bank[0] &&
        (u_dut.u_buffer.bank_index[rd_bank] == SEG_INDEX_W'(x_idx >> ROW_BITS))) begin
      xw_bank = rd_bank;
    end else if (x_unit_bank[1] &&
                 (u_dut.u_buffer.bank_index[!rd_bank] == SEG_INDEX_W'(x_idx >> ROW_BITS))) begin
      xw_bank = !rd_bank;
    end else begin
      xw_bank = wr_bank;
    end
    xw_ram = xw_bank ? point_word_t'(u_dut.u_buffer.g_bank[1].u_ram.g_flops.mem[xw_addr]) :
        point_word_t'(u_dut.u_buffer.g_bank[0].u_ram.g_flops.mem[xw_addr]);
  end

  always_comb begin
    if (GOAL == 0 && inv_on && WINDOWS && active) begin
      // window constants: the window being set up or measured is the latest taken
      if (u_dut.u_window.state != '0) begin
        assert (seg_state == S_FINISH && m_win && m_seg == '0 && m_step == '0 && !m_stop);
      end
      if (seg_state == S_FINISH && u_dut.u_window.state == '0) begin
        assert (!m_win);
      end
      if (w_any) begin
        assert (w_points != '0 && w_points <= POINTS_W'(WIN_MAX_POINTS));
        assert (w_count == clip_count('{slot: w_slot, start: '0, points: w_points,
                                        first_pos: w_first_pos, first_step: w_first_step,
                                        repeats_log2: w_repeats, last: w_last}));
        assert (w_slot < SLOT_W'(NUM_SLOTS));
        assert (w_repeats <= REPEAT_LOG2_W'(MAX_REPEAT_LOG2));
        assert (TRACK || (w_first_pos < SLOT_W'(K) && w_first_step < STEP_W'(POINTS)));
      end
      if (x_valid) begin
        assert (x_count != '0 && x_count <= 16'(WIN_MAX_POINTS));
        assert (TRACK || (x_first_pos < SLOT_W'(K) && x_first_step < STEP_W'(POINTS)));
        assert (TRACK || (x_count <= 16'(K * POINTS) - (16'(x_first_pos) * 16'(POINTS) +
                                                          16'(x_first_step))));
      end
      if (w_any) begin
        assert (u_dut.u_window.slot == w_slot && u_dut.u_window.first_pos == w_first_pos);
        assert (u_dut.u_window.first_step == w_first_step);
        assert (u_dut.u_window.final_window == w_last);
        assert (u_dut.u_window.repeats_log2 == w_repeats);
        assert (u_dut.u_window.request_points == w_points);
        assert (u_dut.u_window.dwell_cycles == 16'(D_CYCLES) << w_repeats);
        assert (w_count != '0 && w_count <= 16'(w_points));
        assert (w_count == clip_count('{slot: w_slot, start: '0, points: w_points,
                                        first_pos: w_first_pos, first_step: w_first_step,
                                        repeats_log2: w_repeats, last: w_last}));
        assert (w_slot < SLOT_W'(NUM_SLOTS));
        assert (w_repeats <= REPEAT_LOG2_W'(MAX_REPEAT_LOG2));
        if (u_dut.u_window.state == 2'd1) begin
          assert (u_dut.u_window.grid_offset == 16'(w_first_step) + 16'(POINTS) *
                  16'(w_first_pos & ((SLOT_W'(1) << u_dut.u_window.bit_index) - 1'b1)));
          assert (u_dut.u_window.points_shift == 16'(POINTS) << u_dut.u_window.bit_index);
        end
        if (u_dut.u_window.state == 2'd2 || u_dut.u_window.state == 2'd3) begin
          assert (u_dut.u_window.grid_offset == 16'(w_first_step) + 16'(POINTS) * 16'(w_first_pos));
        end
        if (u_dut.u_window.state != 2'd1) begin
          assert (16'(u_dut.u_window.settle_cycles) == win_settle(u_dut.u_window.dwell_cycles));
        end
        if (u_dut.u_window.state == 2'd3 || u_dut.u_window.state == 2'd0) begin
          assert (u_dut.u_window.count == w_count);
        end
      end
      if (m_win && seg_state != S_FINISH) begin
        assert (u_dut.u_window.state == '0);
        assert (window_slot == w_slot);
        assert (seg_index <= w_last_seg);
        assert (seg_state == S_RELEASE || seg_state == S_STOP || m_seg == seg_index);
      end
      if (w_any && seg_state == S_RELEASE) begin
        assert (window_slot == w_slot);
      end
      if (w_any && seg_state == S_RELEASE) begin
        assert (seg_index <= w_last_seg);
        if (seg_index == w_last_seg) begin
          assert (!m_win);
        end else begin
          assert (m_win && m_seg == seg_index + 1'b1);
        end
      end
      if (w_any && (meas || seg_state == S_WAIT_BANK || seg_state == S_WAIT_LOCK)) begin
        assert (m_win);
      end
      if (w_any && seg_state == S_STOP) begin
        assert (m_stop);
      end

      // units
      assert (4'(o_own) + w_pending == e_cur + 4'(unit_open));
      // with no open unit the last point on its way out ends a unit
      if (!unit_open && full == '0) begin
        if (pipe_valid) begin
          assert (pipe_end);
        end else if (fifo_count != '0) begin
          assert (fifo_end_before[fifo_count] == fifo_end_before[fifo_count-1'b1] + 1'b1);
        end
      end
      assert (w_pending <= 4'd9);

      // THE FOLLOWED POINT IN ITS WINDOW
      if (x_valid) begin
        assert (x_count != '0 && x_idx < x_count && xo_idx <= x_count);
        assert (x_slot < SLOT_W'(NUM_SLOTS));
        assert (x_pos == '0 && x_step == '0);
        assert (x_ahead <= w_pending);
        assert (!x_win_done || x_state == X_LEFT);
        assert (!x_win_done || (x_ahead == '0 && xo_idx == x_count && !xm));
        if (!x_win_done) begin
          assert (o_own + w_pending > 4'(x_ahead));
          assert (4'(o_own) <= x_ahead);
          assert (e_cur >= x_ahead);
          assert (xm == (x_open && !(seg_state == S_RELEASE && seg_index == w_last_seg)));
          if (!x_open) begin
            assert (e_cur > x_ahead);
          end
          if (x_open) begin
            assert (w_slot == x_slot && w_first_pos == x_first_pos && w_first_step == x_first_step);
            assert (w_count == x_count && w_last == x_w_last);
          end
          if (x_ahead != '0) begin
            assert (xo_idx == '0);
          end
          // points of the followed window in the output FIFO and the read stage
          for (int i = 0; i < 4; i++) begin
            if (3'(i) < fifo_count && fifo_end_before[i] == x_ahead &&
                !fifo_own[i]) begin
              assert (out_n + fifo_x_before[i] < x_count);
              assert (fifo_entry[i].slot == x_slot);
              assert ({fifo_entry[i].slot_pos,
                       fifo_entry[i].step} ==
                      walk(x_first_pos, x_first_step, out_n + fifo_x_before[i]));
              assert (fifo_entry[i].last ==
                      (out_n + fifo_x_before[i] == x_count - 1'b1));
              assert (fifo_entry[i].sweep_last ==
                      (fifo_entry[i].last && x_w_last));
            end
          end
          if (pipe_valid && !pipe_own && fifo_end_before[4] == x_ahead) begin
            assert (out_n + fifo_x_before[4] < x_count);
            assert (pipe_point.slot == x_slot);
            assert ({pipe_point.slot_pos, pipe_point.step} ==
                    walk(x_first_pos, x_first_step, out_n + fifo_x_before[4]));
            assert (pipe_point.last == (out_n + fifo_x_before[4] == x_count - 1'b1));
            assert (pipe_point.sweep_last == (pipe_point.last && x_w_last));
          end
          // banks of the followed window
          for (int k = 0; k < 2; k++) begin
            if (x_unit_bank[k]) begin
              assert (u_dut.u_buffer.bank_slot[k ? !rd_bank : rd_bank] == x_slot);
              assert (u_dut.u_buffer.bank_index[k ? !rd_bank : rd_bank] <= x_last_seg);
              assert (u_dut.u_buffer.bank_steps[k ? !rd_bank : rd_bank] ==
                      ((u_dut.u_buffer.bank_index[k ? !rd_bank : rd_bank] == x_last_seg) ?
                       5'((x_count - 1'b1) & 16'(SEGMENT_STEPS - 1)) + 5'd1 : 5'(SEGMENT_STEPS)));
              assert (u_dut.u_buffer.bank_window_end[k ? !rd_bank : rd_bank] ==
                      (u_dut.u_buffer.bank_index[k ? !rd_bank : rd_bank] == x_last_seg));
              assert (u_dut.u_buffer.bank_final[k ? !rd_bank : rd_bank] ==
                      (u_dut.u_buffer.bank_window_end[k ? !rd_bank : rd_bank] && x_w_last));
              if (u_dut.u_buffer.bank_index[k ? !rd_bank : rd_bank] == '0) begin
                assert (u_dut.u_buffer.bank_first_pos[k ? !rd_bank : rd_bank] == x_first_pos);
                assert (u_dut.u_buffer.bank_first_step[k ? !rd_bank : rd_bank] == x_first_step);
              end
            end
          end
          // the grid walk stands at the next point of the followed window
          if (n_next != '0 && n_next < x_count) begin
            assert ({u_dut.u_buffer.walk_pos, u_dut.u_buffer.walk_step} ==
                    walk(x_first_pos, x_first_step, n_next));
          end
          if (x_unit_bank[0]) begin
            assert (16'(u_dut.u_buffer.bank_index[rd_bank]) * 16'(SEGMENT_STEPS) +
                    16'(drain_row) == n_next);
            if (x_unit_bank[1]) begin
              assert (u_dut.u_buffer.bank_index[!rd_bank] ==
                      u_dut.u_buffer.bank_index[rd_bank] + 1'b1);
            end
          end else if (x_unit_bank[1]) begin
            assert (n_next == '0 && u_dut.u_buffer.bank_index[!rd_bank] == '0);
          end else begin
            assert (n_next == rel_n);
          end
          if (x_open && (x_unit_bank != '0)) begin
            assert (16'(u_dut.u_buffer.bank_index[x_unit_bank[1] ? !rd_bank : rd_bank]) + 1'b1 ==
                    16'(seg_index));
          end
          if (!x_open && (x_unit_bank != '0)) begin
            assert (u_dut.u_buffer.bank_window_end[x_unit_bank[1] ? !rd_bank : rd_bank]);
          end
          if (x_open && (x_unit_bank == '0)) begin
            assert (n_next == rel_n);
          end
          if (x_ahead == '0 && fifo_count == '0 && !pipe_valid) begin
            assert (xo_idx == n_next);
          end

          // where the followed point is
          if (x_idx < out_n) begin
            assert (x_state == X_LEFT);
          end else if (x_idx < out_n + fifo_x_before[4]) begin
            assert (x_state == X_RELEASED);
            for (int i = 0; i < 4; i++) begin
              if (3'(i) < fifo_count && fifo_end_before[i] == x_ahead &&
                  !fifo_own[i] && (out_n + fifo_x_before[i] == x_idx)) begin
                assert (word_ok(fifo_entry[i].word));
                assert (marks_ok(fifo_entry[i].word.flags.retried,
                                 fifo_entry[i].word.flags.flagged,
                                 fifo_entry[i].word.flags.unlock));
              end
            end
          end else if (x_idx < n_next) begin
            assert (x_state == X_RELEASED && pipe_valid && x_pipe_ok);
          end else if (x_idx < rel_n) begin
            assert (x_state == X_RELEASED && stored_ok(xw_ram));
            assert (x_unit_bank[xw_bank != rd_bank] && (xw_bank != wr_bank || full == 2'b11));
            assert (marks_ok(u_dut.u_buffer.bank_retried[xw_bank],
                             u_dut.u_buffer.bank_flagged[xw_bank],
                             u_dut.u_buffer.bank_unlock[xw_bank]));
          end else if (x_open && seg_state == S_STOP) begin
            assert (x_state == X_WAIT || x_state == X_STOPPED);
          end else if (x_open && seg_state != S_FINISH &&
                       (SEG_INDEX_W'(x_idx >> ROW_BITS) == seg_index)) begin
            assert (xw_bank == wr_bank);
            if (seg_state == S_WAIT_BANK) begin
              assert (x_state == X_WAIT && !x_twice && !x_flagged && !x_lock);
            end else begin
              assert (u_dut.u_segment.remeasured == x_twice);
              assert (!x_lock || u_dut.u_segment.unlock_seen);
              assert (!u_dut.u_segment.unlock_seen || x_lock ||
                      ((seg_state == S_RELEASE) ? x_low : seg_low));
              assert (!x_flagged || seg_state == S_RELEASE);
            end
            if (seg_state == S_WAIT_LOCK) begin
              assert (x_state == X_WAIT && x_twice && x_lock);
            end
            if (seg_state == S_RELEASE) begin
              assert (x_state == X_RELEASED && stored_ok(xw_ram));
              assert (x_flagged == u_dut.u_segment.release_flagged);
            end
            if (meas) begin
              if (5'(x_idx[ROW_BITS-1:0]) + 5'd1 < step_in_seg) begin
                assert (x_state == X_MEASURED && stored_ok(xw_ram));
              end else if (5'(x_idx[ROW_BITS-1:0]) + 5'd1 == step_in_seg) begin
                if (x_flight != '0) begin
                  assert (x_state == X_DUMPED);
                end else begin
                  assert (x_state == X_MEASURED && stored_ok(xw_ram));
                end
              end else begin
                assert (x_state == X_WAIT);
              end
            end
          end else begin
            assert (x_state == X_WAIT && !x_twice && !x_flagged && !x_lock);
          end
          if (x_state != X_DUMPED) begin
            assert (x_flight == '0 || !xm || SEG_INDEX_W'(x_idx >> ROW_BITS) != seg_index ||
                    5'(x_idx[ROW_BITS-1:0]) + 5'd1 != step_in_seg);
          end
        end
      end
    end
  end

  // REACHABILITY
  // every released segment so far was measured more than once
  logic all_retried;
  logic seg_retried;

  always_ff @(posedge clk) begin
    if (reset_model) begin
      all_retried <= 1'b1;
      seg_retried <= 1'b0;
    end else if (release_verdict) begin
      all_retried <= all_retried && seg_retried;
      seg_retried <= 1'b0;
    end else if (measure_verdict) begin
      seg_retried <= 1'b1;
    end
  end

  // The engines here prove safety only, so each goal is claimed unreachable
  // and its proof task expects that claim to fail with a trace.
  logic goal_hit;

  always_comb begin
    case (GOAL)
      1: goal_hit = accept && points.data.sweep_last;
      2: goal_hit = accept && is_x && x_twice && x_flagged;
      3: goal_hit = accept && points.data.sweep_last && all_retried;
      4: goal_hit = accept && (points.data.slot_pos == SLOT_W'(1)) && points.data.word.flags.retried;
      default: goal_hit = 1'b0;
    endcase
  end

  always_comb begin
    if (GOAL != 0 && checking) begin
      assert (!goal_hit);
    end
  end

endmodule
