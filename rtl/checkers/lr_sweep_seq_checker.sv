// Assertions on the sweep sequencer's streams, verdicts, pacing and point accounting.
module lr_sweep_seq_checker
  import lr_pkg::*;
#(
    parameter  int unsigned NUM_SLOTS     = 16,
    parameter  int unsigned SEGMENT_STEPS = SEG_STEPS,
    parameter  int unsigned TONE_LATENCY,                             // D_TONE
    localparam int unsigned LEAD_W        = $clog2(TONE_LATENCY + 1)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  start,
    input logic                                  halt,
    input logic                                  comb,
    input logic                                  track,
    input logic       [MAX_SLOTS-1:0]            slot_mask,
    input logic       [ POINTS_W-1:0]            points_desc,
    input logic                                  quiet,
    input logic                                  points_valid,
    input logic                                  points_ready,
    input point_t                                points_data,
    input logic                                  seg_valid,
    input logic                                  seg_ready,
    input rec_beat_t                             seg_data,
    input logic                                  plan_valid,
    input logic                                  plan_ready,
    input ref_plan_t                             plan_data,
    input logic                                  verdict_req,
    input seg_state_t                            verdict_seg,
    input logic                                  verdict_ack,
    input verdict_e                              verdict,
    input logic                                  demod_dump,
    input logic                                  demod_busy,
    input logic                                  dump_valid,
    input dump_t                                 dump_data,
    input logic                                  lo_locked,
    input logic                                  acc_en,
    input logic                                  acc_first,
    input logic                                  flag_en,
    input logic                                  flag_first,
    input logic       [NUM_SLOTS-1:0]            tone_on,
    input logic       [NUM_SLOTS-1:0][AMP_W-1:0] tone_amp,
    input logic                                  buffer_write,
    input logic                                  buffer_wr_bank,
    input logic       [          1:0]            buffer_full,
    input logic                                  release_push,
    input logic       [          2:0]            release_count,
    input logic                                  window_valid,
    input logic                                  window_ready,
    input window_t                               window_data,
    input logic                                  windows_on,
    input logic                                  job_active,
    input logic                                  search,
    input logic                                  design_list,
    input logic       [   FREQ_W-1:0]            tolerance,
    input logic                                  setup_done,
    input logic                                  desc_error
);

  // Checks start after the first reset, because a clock edge may come before
  // it in simulation and the state is random until then.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // rst_n of the cycle before. disable iff (!rst_n) covers only the cycles with
  // rst_n low, so a $past in the first cycle after a reset, which may be one
  // cycle wide, would read a cycle of the reset. Properties that look back
  // also ask for $sampled(rst_n_past).
  logic rst_n_past;

  initial rst_n_past = 1'b0;

  always @(posedge clk) begin
    rst_n_past <= rst_n;
  end

  localparam int unsigned SLOT_BITS = $clog2(NUM_SLOTS);

  // STEP TIMING, see DEMODULATOR TIMING
  logic              step_run;  // a step after its first cycle, up to its dump or drop
  logic [LEAD_W-1:0] step_lead;  // cycles until the step's settings are on the DAC port

  // JOB SHAPE
  logic [  SLOT_W:0] comb_slots;
  logic [  SLOT_W:0] slot_count;
  logic [      15:0] total;
  logic [SLOT_W-1:0] top_slot;

  always_comb begin
    comb_slots = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      comb_slots = comb_slots + (SLOT_W + 1)'(slot_mask[slot]);
    end
  end
  // A track job runs one single-tone window of P points per masked slot
  assign slot_count = (comb && !track) ? comb_slots : (SLOT_W + 1)'(1);
  assign total = (track ? 16'(comb_slots) : 16'(slot_count)) * 16'(points_desc);

  always_comb begin
    top_slot = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slot_mask[slot]) begin
        top_slot = SLOT_W'(slot);
      end
    end
  end

  // POINT ACCOUNTING
  logic                       accept;
  logic [         31:0]       cycle;
  logic [         31:0]       row_time;
  logic                       row_seen;
  logic [NUM_SLOTS-1:0][31:0] slot_time;
  logic [NUM_SLOTS-1:0]       slot_seen;
  logic [         15:0]       released;
  logic [   STEP_W-1:0]       next_step;
  logic [   SLOT_W-1:0]       next_pos;
  logic [         15:0]       allowed;  // points of segments with a release verdict
  logic [         15:0]       segment_steps;
  logic                       release_verdict;

  // WINDOW SHAPE
  // A re-search window is measured after the job's own sweep. Its points
  // follow the sweep's last point, and the window being measured is always
  // the latest request taken.
  localparam int unsigned WINDOW_QUEUE = 4;

  logic                             window_take;
  logic    [            15:0]       span_points;
  logic    [            15:0]       clipped;
  logic    [            15:0]       measure_points;  // points of the window in measurement
  logic                             own_done;  // the job's own sweep has left
  window_t [WINDOW_QUEUE-1:0]       queue;
  logic    [WINDOW_QUEUE-1:0][15:0] queue_count;
  logic    [             2:0]       queue_used;
  logic    [            15:0]       window_left;
  logic    [      SLOT_W-1:0]       walk_pos;
  logic    [      STEP_W-1:0]       walk_step;
  logic                             window_first;
  logic    [      SLOT_W-1:0]       expect_pos;
  logic    [      STEP_W-1:0]       expect_step;
  logic                             window_point;
  logic                             window_end;

  assign window_take = window_valid && window_ready;
  assign span_points = 16'(slot_count) * 16'(points_desc) -
      (16'(window_data.first_pos) * 16'(points_desc) + 16'(window_data.first_step));
  assign clipped = (!track && (span_points < 16'(window_data.points))) ? span_points :
      16'(window_data.points);
  assign window_point = accept && own_done;
  assign expect_pos = window_first ? queue[0].first_pos : walk_pos;
  assign expect_step = window_first ? queue[0].first_step : walk_step;
  assign window_end = (window_left == 16'd1);

  assign accept = points_valid && points_ready;
  assign segment_steps = windows_on ?
      (((16'(verdict_seg.index) + 1'b1) * 16'(SEGMENT_STEPS) > measure_points) ?
       measure_points - 16'(verdict_seg.index) * 16'(SEGMENT_STEPS) : 16'(SEGMENT_STEPS)) :
      (((16'(verdict_seg.index) + 1'b1) * 16'(SEGMENT_STEPS) > 16'(points_desc)) ?
       16'(points_desc) - 16'(verdict_seg.index) * 16'(SEGMENT_STEPS) : 16'(SEGMENT_STEPS));

  always_ff @(posedge clk) begin
    if (!rst_n || halt || start) begin
      measure_points <= '0;
      own_done       <= 1'b0;
      queue          <= '0;
      queue_count    <= '0;
      queue_used     <= '0;
      window_left    <= '0;
      walk_pos       <= '0;
      walk_step      <= '0;
      window_first   <= 1'b1;
    end else begin
      if (accept && !own_done && points_data.sweep_last) begin
        own_done <= 1'b1;
      end
      if (window_take) begin
        measure_points <= clipped;
      end
      if (window_point) begin
        window_first <= window_end;
        if (!track && ({1'b0, expect_step} == points_desc - 1'b1)) begin
          walk_pos  <= expect_pos + 1'b1;
          walk_step <= '0;
        end else begin
          walk_pos  <= expect_pos;
          walk_step <= expect_step + 1'b1;
        end
      end
      // Queue of taken windows whose points have not all left
      if (window_point && window_end) begin
        for (int index = 0; index < WINDOW_QUEUE - 1; index++) begin
          queue[index]       <= queue[index+1];
          queue_count[index] <= queue_count[index+1];
        end
        if (window_take) begin
          queue[queue_used-1'b1]       <= window_data;
          queue_count[queue_used-1'b1] <= clipped;
        end else begin
          queue_used <= queue_used - 1'b1;
        end
        window_left <= (queue_used > 3'd1) ? queue_count[1] : clipped;
      end else begin
        if (window_take) begin
          queue[queue_used[1:0]]       <= window_data;
          queue_count[queue_used[1:0]] <= clipped;
          queue_used                   <= queue_used + 1'b1;
          if (queue_used == '0) begin
            window_left <= clipped;
          end
        end
        if (window_point) begin
          window_left <= window_left - 1'b1;
        end
      end
    end
  end
  // An ack counts for the request it answers. The error monitor answers a
  // request of the halt cycle one cycle later, when the sequencer has dropped it.
  assign release_verdict = verdict_ack && verdict_req && ((verdict == VERDICT_RELEASE) ||
      (verdict == VERDICT_RELEASE_CLIPPED) || (verdict == VERDICT_RELEASE_GAP));

  always_ff @(posedge clk) begin
    if (!rst_n || halt || start) begin
      cycle <= '0;
      row_time <= '0;
      row_seen <= 1'b0;
      slot_time <= '0;
      slot_seen <= '0;
      released <= '0;
      next_step <= '0;
      next_pos <= '0;
      allowed <= '0;
    end else begin
      cycle <= cycle + 1'b1;
      if (release_verdict) begin
        allowed <= allowed + (windows_on ? segment_steps : 16'(slot_count) * segment_steps);
      end
      if (accept) begin
        released <= released + 1'b1;
        slot_time[points_data.slot[SLOT_BITS-1:0]] <= cycle;
        slot_seen[points_data.slot[SLOT_BITS-1:0]] <= 1'b1;
        if (points_data.slot_pos == '0) begin
          row_time <= cycle;
          row_seen <= 1'b1;
        end
        if ({1'b0, next_pos} == slot_count - 1'b1) begin
          next_pos  <= '0;
          next_step <= ({1'b0, next_step} == points_desc - 1'b1) ? '0 : next_step + 1'b1;
        end else begin
          next_pos <= next_pos + 1'b1;
        end
      end
    end
  end

  // POINT FATE
  // Every point of a segment ends measured, measured again or flagged, and
  // none is lost: each dump measures the next step of the open measurement,
  // a verdict that measures again starts it over, and a release queues the
  // segment's points, rows in order and slots ascending, with the words of
  // the released measurement and the segment's marks. Every point that
  // leaves takes the next queued point and carries its word and marks.
  typedef struct packed {
    point_word_t word;
    logic        retried;
    logic        flagged;
    logic        unlock_min;  // a WAIT_LOCK verdict on the segment
    logic        unlock_max;  // or lo_locked low while it was measured
  } fate_t;

  logic [4:0] meas_steps;  // dumps of the measurement
  point_word_t [SEGMENT_STEPS-1:0][NUM_SLOTS-1:0] meas_word;
  logic [SEGMENT_STEPS-1:0][NUM_SLOTS-1:0] meas_have;
  logic seg_again;  // measured before
  logic seg_lock;  // a WAIT_LOCK verdict on it
  logic seg_low;  // lo_locked low since a release
  logic meas_verdict;
  logic release_clip;
  fate_t fate_queue[$];
  fate_t fate_head;
  logic fate_any;
  logic beat_row_ok;
  logic [$clog2(SEGMENT_STEPS)-1:0] beat_row;

  assign meas_verdict = verdict_ack && verdict_req && ((verdict == VERDICT_RETRY_LOWER) ||
      (verdict == VERDICT_REMEASURE) || (verdict == VERDICT_WAIT_LOCK));
  assign release_clip = (verdict == VERDICT_RELEASE_CLIPPED) || (verdict == VERDICT_RELEASE_GAP);
  assign beat_row = ($clog2(SEGMENT_STEPS))'(meas_steps - 1'b1);
  assign beat_row_ok = (meas_steps != '0) && (meas_steps <= 5'(SEGMENT_STEPS)) &&
      ({1'b0, dump_data.slot} < (SLOT_W + 1)'(NUM_SLOTS));

  always_ff @(posedge clk) begin
    if (!rst_n || halt || start) begin
      meas_steps <= '0;
      meas_have  <= '0;
      seg_again  <= 1'b0;
      seg_lock   <= 1'b0;
      seg_low    <= 1'b0;
      fate_queue.delete();
    end else begin
      if (accept && fate_queue.size() != 0) begin
        void'(fate_queue.pop_front());
      end
      if (demod_dump) begin
        meas_steps <= meas_steps + 1'b1;
      end
      if (dump_valid && beat_row_ok) begin
        meas_word[beat_row][dump_data.slot[SLOT_BITS-1:0]] <= dump_data.word;
        meas_have[beat_row][dump_data.slot[SLOT_BITS-1:0]] <= 1'b1;
      end
      if (release_verdict) begin
        for (int row = 0; row < SEGMENT_STEPS; row++) begin
          for (int slot = 0; slot < NUM_SLOTS; slot++) begin
            if ((5'(row) < meas_steps) && meas_have[row][slot]) begin
              fate_queue.push_back('{word: meas_word[row][slot], retried: seg_again,
                                   flagged: release_clip, unlock_min: seg_lock,
                                   unlock_max: seg_lock || seg_low || !lo_locked});
            end
          end
        end
        meas_steps <= '0;
        meas_have  <= '0;
        seg_again  <= 1'b0;
        seg_lock   <= 1'b0;
        seg_low    <= 1'b0;
      end else begin
        if (!lo_locked) begin
          seg_low <= 1'b1;
        end
        if (meas_verdict) begin
          meas_steps <= '0;
          meas_have  <= '0;
          seg_again  <= 1'b1;
          if (verdict == VERDICT_WAIT_LOCK) begin
            seg_lock <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    fate_any  = (fate_queue.size() != 0);
    fate_head = fate_any ? fate_queue[0] : '0;
  end

  // A verdict covers every step of its segment, each with all its points
  a_verdict_steps :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) verdict_req |-> (16'(meas_steps) == segment_steps) && (meas_have[0] != '0) &&
      (meas_have[beat_row] == meas_have[0]));

  // A dumped point belongs to a step of the open measurement, once
  a_beat_row :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) dump_valid |-> beat_row_ok && !meas_have[beat_row][dump_data.slot[SLOT_BITS-1:0]]);

  // Every point that leaves was released, with the word of its released
  // measurement, retried when its segment was measured more than once,
  // flagged when released clipped or with a gap, and unlock as its segment
  a_point_released :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) accept |-> fate_any);

  a_point_word :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) accept && fate_any |-> (points_data.word.mant_i == fate_head.word.mant_i) &&
      (points_data.word.mant_q == fate_head.word.mant_q) &&
      (points_data.word.exp == fate_head.word.exp) &&
      (points_data.word.flags.adc_over == fate_head.word.flags.adc_over) &&
      (points_data.word.flags.dac_clip == fate_head.word.flags.dac_clip) &&
      (points_data.word.flags.gap == fate_head.word.flags.gap));

  a_point_marks :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) accept && fate_any |->
      (points_data.word.flags.retried == (fate_head.word.flags.retried || fate_head.retried)) &&
      (points_data.word.flags.flagged == (fate_head.word.flags.flagged || fate_head.flagged)) &&
      (!(fate_head.word.flags.unlock || fate_head.unlock_min) || points_data.word.flags.unlock) &&
      (!points_data.word.flags.unlock || fate_head.word.flags.unlock || fate_head.unlock_max));

  // Points leave in sweep order, so each leaves once, and the sweep ends after K*P of them
  a_point_order :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) accept && !own_done |-> (points_data.step == next_step) && (points_data.slot_pos == next_pos));

  a_sweep_count :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) accept && !own_done && points_data.sweep_last |-> (released + 1'b1 == total));

  a_last_flags :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) accept && !own_done |-> (points_data.last == ({1'b0, points_data.step} == points_desc - 1'b1))
      && (points_data.sweep_last ==
          (points_data.last && ({1'b0, points_data.slot_pos} == slot_count - 1'b1) &&
           (!track || (points_data.slot == top_slot)))));

  a_after_verdict :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) accept |-> (released < allowed));

  a_slot_spacing :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) accept && slot_seen[points_data.slot[SLOT_BITS-1:0]] |->
      (cycle - slot_time[points_data.slot[SLOT_BITS-1:0]] >= MIN_STEP_CYCLES));

  a_row_spacing :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) accept && (points_data.slot_pos == '0) && row_seen |-> (cycle - row_time >= MIN_STEP_CYCLES));

  // WINDOW POINTS
  a_window_expected :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) window_point |-> (queue_used != '0));

  a_window_walk :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) window_point |-> (points_data.slot == queue[0].slot) && (points_data.slot_pos == expect_pos) &&
      (points_data.step == expect_step));

  a_window_last :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) window_point |-> (points_data.last == window_end) &&
      (points_data.sweep_last == (window_end && queue[0].last)));

  a_window_queue :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) window_take |-> (queue_used < 3'(WINDOW_QUEUE)));

  // WINDOW REQUESTS
  a_window_hold :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  ) || !$sampled(
      job_active
  )) window_valid && !window_ready |=> window_valid && $stable(
      window_data
  ));

  a_window_limits :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) window_take |-> (window_data.points != '0) && (window_data.points <= POINTS_W'(MAX_POINTS)) &&
      (window_data.repeats_log2 <= REPEAT_LOG2_W'(MAX_REPEAT_LOG2)) &&
      (track || (({1'b0, window_data.first_pos} < slot_count) &&
                 ({1'b0, window_data.first_step} < points_desc))));

  a_window_between :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) window_ready |-> !plan_valid && !flag_first && !step_run && !flag_en && !verdict_req);

  a_windows_on_rise :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || !$sampled(
      rst_n_past
  ) || $sampled(
      halt
  ) || $sampled(
      start
  )) $rose(
      windows_on
  ) |-> $past(
      window_take
  ));

  a_windows_on_hold :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  ) || $sampled(
      start
  )) windows_on && job_active |=> windows_on);

  // STREAM HANDSHAKES
  a_points_hold :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) points_valid && !points_ready |=> points_valid && $stable(
      points_data
  ));

  a_records_hold :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) seg_valid && !seg_ready |=> seg_valid && $stable(
      seg_data
  ));

  a_plan_hold :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) plan_valid && !plan_ready |=> plan_valid && $stable(
      plan_data
  ));

  // VERDICT HANDSHAKE
  a_verdict_hold :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) verdict_req && !verdict_ack |=> verdict_req && $stable(
      verdict_seg
  ));

  // The error monitor acks one cycle after it sees the request, so a request
  // of the halt cycle, which the halt withdraws, gets its ack in the next cycle
  a_verdict_ack :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) verdict_ack |-> verdict_req || ($past(
      rst_n && halt && verdict_req && !verdict_ack
  )));

  a_verdict_drop :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) verdict_ack |=> !verdict_req);

  a_retry_limit :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) verdict_ack && verdict_req &&
      (verdict == VERDICT_RETRY_LOWER) |-> (verdict_seg.atten != ATTEN_W'(MAX_ATTEN)));

  // DEMODULATOR TIMING
  // A step starts with flag_first in its first settle cycle. Its clip flag
  // window (flag_en) opens TONE_LATENCY cycles later, when the step's settings
  // reach the DAC port, or with the dwell when the settle is shorter, and ends
  // with its last integrated beat. A step ends with its dump, or is dropped in
  // any settle or integration cycle with quiet low.
  always_ff @(posedge clk) begin
    if (!rst_n || halt || start) begin
      step_run  <= 1'b0;
      step_lead <= '0;
    end else if (flag_first) begin
      step_run  <= 1'b1;
      step_lead <= LEAD_W'(TONE_LATENCY - 1);
    end else begin
      if (!quiet || demod_dump) begin
        step_run <= 1'b0;
      end
      if (step_lead != '0) begin
        step_lead <= step_lead - 1'b1;
      end
    end
  end

  a_flag_window :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) flag_en == (acc_en || (!flag_first && step_run && (step_lead == '0) && !demod_dump)));

  a_acc_in_flags :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) acc_en |-> flag_en);

  a_acc_first :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) acc_first |-> acc_en);

  a_flag_first :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) flag_first |-> !step_run);

  a_dump_after_dwell :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) demod_dump |-> $past(
      rst_n && acc_en
  ) && !acc_en && !flag_en);

  a_dump_idle :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) demod_dump |-> !demod_busy);

  // TONES
  a_quiet_mute :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  )) !quiet |-> (tone_amp == '0));

  a_off_mute :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  )) (tone_on == '0) |-> (tone_amp == '0));

  a_quiet_start :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) !quiet |-> !flag_first);

  a_quiet_dwell :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) !quiet && (flag_en || step_run) |=> !flag_en || flag_first);

  // SEGMENT BUFFER
  a_bank_owner :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) buffer_write |-> !buffer_full[buffer_wr_bank]);

  a_release_room :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) release_push |-> (release_count < 3'd4));

  // DESCRIPTOR
  // A search against the design list is refused while the job's shadowed
  // TOLERANCE is zero. The setup decides about 30 cycles after the start.
  localparam int unsigned SETUP_LIMIT = 64;
  localparam int unsigned SETUP_WAIT_W = $clog2(SETUP_LIMIT + 1);

  logic                    design_refusal;
  logic                    refusal_due;
  logic [SETUP_WAIT_W-1:0] refusal_wait;

  assign design_refusal = search && design_list && (tolerance == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || halt || desc_error || !job_active) begin
      refusal_due  <= 1'b0;
      refusal_wait <= '0;
    end else if (start) begin
      refusal_due  <= design_refusal;
      refusal_wait <= '0;
    end else if (refusal_due && (refusal_wait != '1)) begin
      refusal_wait <= refusal_wait + 1'b1;
    end
  end

  a_design_list_refused :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) setup_done |-> !design_refusal);

  a_design_list_error :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) refusal_due |-> (refusal_wait < SETUP_WAIT_W'(SETUP_LIMIT)));

  // HALT
  a_halt_flush :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  )) halt |=> !points_valid && !seg_valid && !plan_valid && !verdict_req && !flag_first &&
      !flag_en && !demod_dump && (tone_on == '0));

endmodule

bind lr_sweep_seq lr_sweep_seq_checker #(
    .NUM_SLOTS    (NUM_SLOTS),
    .SEGMENT_STEPS(SEGMENT_STEPS),
    .TONE_LATENCY (D_TONE)
) u_sweep_seq_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (job.start),
    .halt          (job.halt),
    .comb          (job.desc.comb),
    .track         (job.desc.kind == JOB_TRACK),
    .slot_mask     (job.desc.slot_mask),
    .points_desc   (job.desc.points),
    .quiet         (pulse_state.quiet),
    .points_valid  (points.valid),
    .points_ready  (points.ready),
    .points_data   (points.data),
    .seg_valid     (seg_records.valid),
    .seg_ready     (seg_records.ready),
    .seg_data      (seg_records.data),
    .plan_valid    (ref_plan.valid),
    .plan_ready    (ref_plan.ready),
    .plan_data     (ref_plan.data),
    .verdict_req   (verdict.req),
    .verdict_seg   (verdict.seg),
    .verdict_ack   (verdict.ack),
    .verdict       (verdict.verdict),
    .demod_dump    (demod.dump),
    .demod_busy    (demod.busy),
    .dump_valid    (dump.valid),
    .dump_data     (dump.data),
    .lo_locked     (lo_locked),
    .acc_en        (demod.acc_en),
    .acc_first     (demod.acc_first),
    .flag_en       (demod.flag_en),
    .flag_first    (demod.flag_first),
    .tone_on       (tone.on),
    .tone_amp      (tone.amp),
    .buffer_write  (u_buffer.write),
    .buffer_wr_bank(u_buffer.wr_bank),
    .buffer_full   (u_buffer.full),
    .release_push  (out_push),
    .release_count (out_count),
    .window_valid  (window.valid),
    .window_ready  (window.ready),
    .window_data   (window.data),
    .windows_on    (window.windows_on),
    .job_active    (job.active),
    .search        (job.desc.kind == JOB_SEARCH),
    .design_list   (job.desc.use_design_list),
    .tolerance     (job.cfg.tolerance),
    .setup_done    (setup_done),
    .desc_error    (desc_error)
);
