// Segment state machine of the sweep sequencer: steps, verdicts, retries and release.
module lr_sweep_segment
  import lr_pkg::*;
#(
    parameter  int unsigned NUM_SLOTS     = 16,
    parameter  int unsigned SEGMENT_STEPS = SEG_STEPS,
    localparam int unsigned SLOT_BITS     = $clog2(NUM_SLOTS)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              flush,
    input logic              start,
    input logic [FREQ_W-1:0] start_freq,
    input logic [FREQ_W-1:0] step_freq_word,

    // Job constants
    input logic                               setup_done,
    input logic                               setup_error,
    input logic [  NUM_SLOTS-1:0]             slots,
    input logic [  NUM_SLOTS-1:0][FREQ_W-1:0] offset,
    input logic                               track,
    input logic [     FREQ_W-1:0]             half_span,
    input logic [  NUM_SLOTS-1:0][FREQ_W-1:0] table_freq,    // active tone table
    input logic [SEG_INDEX_W-1:0]             last_segment,
    input logic [            4:0]             last_steps,

    // Re-search windows
    input  logic                   window_go,
    input  logic                   window_mode,
    input  logic [     SLOT_W-1:0] window_req_slot,
    input  logic [     FREQ_W-1:0] window_start,
    input  logic                   window_final,
    input  logic [SEG_INDEX_W-1:0] window_last_segment,
    input  logic [            4:0] window_last_steps,
    output logic                   window_waiting,

    // Surroundings
    input logic quiet,
    input logic lo_locked,

    // Step timer
    output logic launch,
    output logic cancel,
    input  logic timer_measuring,
    input  logic timer_dump,

    // Tones
    output logic [NUM_SLOTS-1:0]             meas_slots,  // slots of the current step
    output logic [NUM_SLOTS-1:0]             tone_on,
    output logic [NUM_SLOTS-1:0][FREQ_W-1:0] tone_freq,
    output logic [  ATTEN_W-1:0]             atten,

    // Measure side of the segment buffer
    output logic       seg_begin,
    output logic       write_en,
    output logic       wr_bank,       // bank of the segment being measured
    input  logic [4:0] rows_written,
    input  logic       seg_clipped,
    input  logic       seg_gap,
    input  logic [1:0] bank_free,

    // Release to the drain side
    output logic                   release_seg,
    output logic [            4:0] release_steps,
    output logic                   release_retried,
    output logic                   release_flagged,
    output logic                   release_unlock,
    output logic [SEG_INDEX_W-1:0] release_index,
    output logic [     SLOT_W-1:0] release_slot,
    output logic [     FREQ_W-1:0] release_freq,       // position 0 at the first step
    output logic                   release_final,      // last segment of the job or the pass
    output logic                   release_window_end, // last segment of a re-search window

    // Verdict
    output logic       verdict_req,
    output seg_state_t verdict_seg,
    input  logic       verdict_ack,
    input  verdict_e   verdict,

    // Segment record
    input  logic        record_free,
    output logic        record_push,
    output logic [63:0] record_body,
    output logic [ 7:0] record_aux
);

  typedef enum logic [3:0] {
    SEG_IDLE,
    SEG_SETUP,
    SEG_WAIT_BANK,
    SEG_NEXT_STEP,
    SEG_STEP,
    SEG_COLLECT,
    SEG_VERDICT,
    SEG_WAIT_LOCK,
    SEG_RELEASE,
    SEG_FINISH,
    SEG_STOP
  } seg_state_e;

  seg_state_e                   state;
  logic       [SEG_INDEX_W-1:0] seg_index;
  logic       [            4:0] step_in_seg;
  logic       [            4:0] seg_steps;
  logic       [     FREQ_W-1:0] seg_freq;  // position 0 at the first step of the segment
  logic       [     FREQ_W-1:0] step_freq;  // position 0 at the current step
  logic       [            1:0] retries;
  logic       [            1:0] gap_retries;
  logic                         remeasured;
  logic                         seg_unlock;
  logic                         clipped_seen;
  logic                         unlock_seen;
  logic                         gap_seen;
  verdict_e                     final_verdict;
  logic                         tones;
  logic                         last_seg;
  logic                         unlocked;
  logic                         retry;
  logic       [     SLOT_W-1:0] window_slot;  // slot of the track window
  logic       [     SLOT_W-1:0] first_slot;
  logic       [     SLOT_W-1:0] next_slot;
  logic                         more_windows;
  logic       [     FREQ_W-1:0] first_freq;
  logic       [     FREQ_W-1:0] next_freq;

  assign last_seg  = window_mode ? (seg_index == window_last_segment) : (seg_index == last_segment);
  assign seg_steps = !last_seg ? 5'(SEGMENT_STEPS) : window_mode ? window_last_steps : last_steps;
  assign unlocked  = !lo_locked;

  // TRACK WINDOWS
  // Windows run in ascending slot order, each centred on its slot's active frequency.
  always_comb begin
    first_slot = '0;
    next_slot = '0;
    more_windows = 1'b0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (slots[slot]) begin
        first_slot = SLOT_W'(slot);
      end
      if (slots[slot] && (SLOT_W'(slot) > window_slot)) begin
        next_slot = SLOT_W'(slot);
        more_windows = 1'b1;
      end
    end
  end

  assign first_freq = table_freq[first_slot[SLOT_BITS-1:0]] - half_span;
  assign next_freq  = table_freq[next_slot[SLOT_BITS-1:0]] - half_span;

  always_comb begin
    meas_slots = slots;
    if (track || window_mode) begin
      meas_slots = '0;
      meas_slots[window_slot[SLOT_BITS-1:0]] = 1'b1;
    end
  end

  // STEP CONTROL
  // Quiet drops in a pulse job's first cycle with no notice, so it can fall
  // in the cycle after a launch. The cancel in that cycle also keeps the
  // step's first beat from the demodulator, so no step starts outside quiet.
  assign launch = (state == SEG_NEXT_STEP) && quiet;
  assign cancel = (state == SEG_STEP) && timer_measuring && !quiet;
  assign write_en = (state == SEG_NEXT_STEP) || (state == SEG_STEP) || (state == SEG_COLLECT);

  // Verdicts that measure the same segment again
  assign retry = verdict_ack && ((verdict == VERDICT_RETRY_LOWER) ||
      (verdict == VERDICT_REMEASURE));
  assign seg_begin = ((state == SEG_WAIT_BANK) && bank_free[wr_bank]) ||
      ((state == SEG_VERDICT) && retry) || ((state == SEG_WAIT_LOCK) && lo_locked);

  // VERDICT REQUEST
  assign verdict_req = (state == SEG_VERDICT);
  always_comb begin
    verdict_seg = '0;
    verdict_seg.index = seg_index;
    verdict_seg.atten = atten;
    verdict_seg.retries = retries;
    verdict_seg.gap_retries = gap_retries;
    verdict_seg.flags.clipped = seg_clipped;
    verdict_seg.flags.unlock = seg_unlock;
    verdict_seg.flags.gap = seg_gap;
  end

  // RELEASE AND RECORD
  assign release_seg = (state == SEG_RELEASE) && record_free;
  assign record_push = release_seg;
  assign release_steps = seg_steps;
  assign release_index = seg_index;
  assign release_retried = remeasured;
  assign release_flagged = (final_verdict == VERDICT_RELEASE_CLIPPED) ||
      (final_verdict == VERDICT_RELEASE_GAP);
  assign release_unlock = unlock_seen;
  assign release_slot = window_slot;
  assign release_freq = seg_freq;
  assign release_final = window_mode ? (last_seg && window_final) :
      (last_seg && !(track && more_windows));
  assign release_window_end = window_mode && last_seg;
  assign record_aux = (track || window_mode) ? 8'(window_slot) : '0;
  assign window_waiting = (state == SEG_FINISH);
  always_comb begin
    record_body = '0;
    record_body[1:0] = atten;
    record_body[3:2] = retries;
    record_body[5:4] = gap_retries;
    record_body[8:6] = final_verdict;
    record_body[9] = clipped_seen;
    record_body[10] = unlock_seen;
    record_body[11] = gap_seen;
  end

  // TONES
  assign tone_on = tones ? meas_slots : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tone_freq <= '0;
    end else if (launch) begin
      // Only the measured slots step, so a silent slot keeps its frequency
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (meas_slots[slot]) begin
          tone_freq[slot] <= window_mode ? step_freq : step_freq + offset[slot];
        end
      end
    end
  end

  // SEGMENT STATE
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= SEG_IDLE;
      seg_index <= '0;
      step_in_seg <= '0;
      seg_freq <= '0;
      step_freq <= '0;
      atten <= '0;
      retries <= '0;
      gap_retries <= '0;
      remeasured <= 1'b0;
      seg_unlock <= 1'b0;
      clipped_seen <= 1'b0;
      unlock_seen <= 1'b0;
      gap_seen <= 1'b0;
      final_verdict <= VERDICT_RELEASE;
      tones <= 1'b0;
      wr_bank <= 1'b0;
      window_slot <= '0;
    end else if (start) begin
      state <= SEG_SETUP;
      seg_index <= '0;
      step_in_seg <= '0;
      seg_freq <= start_freq;
      step_freq <= start_freq;
      atten <= '0;
      retries <= '0;
      gap_retries <= '0;
      remeasured <= 1'b0;
      seg_unlock <= 1'b0;
      clipped_seen <= 1'b0;
      unlock_seen <= 1'b0;
      gap_seen <= 1'b0;
      final_verdict <= VERDICT_RELEASE;
      tones <= 1'b0;
      wr_bank <= 1'b0;
      window_slot <= '0;
    end else begin
      // LO unlock anywhere in the segment
      if (write_en && unlocked) begin
        seg_unlock <= 1'b1;
      end

      if (seg_begin) begin
        step_in_seg <= '0;
        step_freq   <= seg_freq;
        seg_unlock  <= 1'b0;
      end

      case (state)
        SEG_SETUP: begin
          if (setup_error) begin
            state <= SEG_STOP;
          end else if (setup_done) begin
            state <= SEG_WAIT_BANK;
            if (track) begin
              window_slot <= first_slot;
              seg_freq <= first_freq;
            end
          end
        end

        SEG_WAIT_BANK: begin
          if (bank_free[wr_bank]) begin
            state <= SEG_NEXT_STEP;
          end
        end

        SEG_NEXT_STEP: begin
          if (quiet) begin
            state <= SEG_STEP;
            tones <= 1'b1;
          end
        end

        SEG_STEP: begin
          if (cancel) begin
            state <= SEG_NEXT_STEP;
          end else if (timer_dump) begin
            step_in_seg <= step_in_seg + 1'b1;
            step_freq   <= step_freq + step_freq_word;
            if (step_in_seg == seg_steps - 1'b1) begin
              state <= SEG_COLLECT;
            end else begin
              state <= SEG_NEXT_STEP;
            end
          end
        end

        SEG_COLLECT: begin
          if (rows_written == seg_steps) begin
            state <= SEG_VERDICT;
          end
        end

        SEG_VERDICT: begin
          if (verdict_ack) begin
            clipped_seen <= clipped_seen || seg_clipped;
            unlock_seen <= unlock_seen || seg_unlock || (verdict == VERDICT_WAIT_LOCK);
            gap_seen <= gap_seen || seg_gap;
            final_verdict <= verdict;
            case (verdict)
              VERDICT_RELEASE, VERDICT_RELEASE_CLIPPED, VERDICT_RELEASE_GAP: begin
                state <= SEG_RELEASE;
              end

              VERDICT_RETRY_LOWER: begin
                state <= SEG_NEXT_STEP;
                remeasured <= 1'b1;
                retries <= retries + 1'b1;
                if (atten != ATTEN_W'(MAX_ATTEN)) begin
                  atten <= atten + 1'b1;
                end
              end

              VERDICT_REMEASURE: begin
                state <= SEG_NEXT_STEP;
                remeasured <= 1'b1;
                gap_retries <= gap_retries + 1'b1;
              end

              VERDICT_WAIT_LOCK: begin
                state <= SEG_WAIT_LOCK;
                remeasured <= 1'b1;
              end

              default: state <= SEG_STOP;
            endcase
          end
        end

        SEG_WAIT_LOCK: begin
          if (lo_locked) begin
            state <= SEG_NEXT_STEP;
          end
        end

        SEG_RELEASE: begin
          if (record_free) begin
            wr_bank <= !wr_bank;
            seg_freq <= step_freq;
            atten <= '0;
            retries <= '0;
            gap_retries <= '0;
            remeasured <= 1'b0;
            clipped_seen <= 1'b0;
            unlock_seen <= 1'b0;
            gap_seen <= 1'b0;
            if (release_final || release_window_end) begin
              state <= SEG_FINISH;
              tones <= 1'b0;
            end else if (last_seg) begin
              // Silent until the next window's first step, to avoid its slot
              // sounding at a stale frequency
              state <= SEG_WAIT_BANK;
              tones <= 1'b0;
              seg_index <= '0;
              window_slot <= next_slot;
              seg_freq <= next_freq;
            end else begin
              state <= SEG_WAIT_BANK;
              seg_index <= seg_index + 1'b1;
            end
          end
        end

        // A taken request leaves the wait at once, so one request is taken at a time
        SEG_FINISH: begin
          if (window_go) begin
            state <= SEG_WAIT_BANK;
            seg_index <= '0;
            window_slot <= window_req_slot;
            seg_freq <= window_start;
          end
        end

        SEG_STOP: tones <= 1'b0;

        default: ;
      endcase
    end
  end

endmodule
