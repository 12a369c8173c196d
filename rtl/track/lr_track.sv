// Tracking decisions of a track job: retune, hold or lost per slot, re-search windows and commits.
module lr_track
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16,
    localparam int unsigned SLOT_BITS = $clog2(NUM_SLOTS),
    localparam int unsigned COUNT_W = 7,
    localparam int unsigned OFFSET_W = 24  // ring offsets in bytes
) (
    input logic clk,
    input logic rst_n,

           lr_job_if.unit                         job,
           lr_stream_if.monitor                   cands,
           lr_stream_if.monitor                   points,
    input  logic                                  cand_overflow,
    input  logic                                  chain_done,
           lr_window_if.requester                 window,
           lr_tone_table_if.writer                tone_table,
           lr_stream_if.source                    records,
           lr_fit_if.reader                       fit,
    input  logic                                  report_idle,
    input  logic                   [OFFSET_W-1:0] report_head,
    output logic                                  done
);

  typedef enum logic [1:0] {
    OUTCOME_HOLD   = 2'd0,
    OUTCOME_RETUNE = 2'd1,
    OUTCOME_LOST   = 2'd2
  } outcome_e;

  typedef enum logic [3:0] {
    TRACK_IDLE,
    TRACK_SPAN,
    TRACK_PASS,
    TRACK_DRAIN,
    TRACK_DECIDE,
    TRACK_REQUEST_FORM,
    TRACK_REQUEST,
    TRACK_RECORD_FORM,
    TRACK_RECORD,
    TRACK_LANDING,
    TRACK_DONE,
    TRACK_FIT,
    TRACK_END
  } track_state_e;

  localparam int unsigned REC_TRACK_WORDS = 3;

  logic flush;

  // A job ends by halt or by its done, and both drop every state of the unit
  assign flush = job.halt || !(job.active || job.start);

  // REFERENCE ENTRIES
  logic [NUM_SLOTS-1:0][FREQ_W-1:0] ref_freq;
  logic [NUM_SLOTS-1:0][ AMP_W-1:0] ref_amp;
  logic [NUM_SLOTS-1:0][      15:0] ref_angle;
  logic [NUM_SLOTS-1:0][      31:0] ref_threshold;
  logic [NUM_SLOTS-1:0]             job_slots;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ref_freq      <= '0;
      ref_amp       <= '0;
      ref_angle     <= '0;
      ref_threshold <= '0;
      job_slots     <= '0;
    end else if (job.start) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        ref_freq[slot]      <= tone_table.active[slot].freq;
        ref_amp[slot]       <= tone_table.active[slot].amp;
        ref_angle[slot]     <= tone_table.active[slot].angle;
        ref_threshold[slot] <= tone_table.active[slot].threshold;
      end
      job_slots <= job.desc.slot_mask[NUM_SLOTS-1:0];
    end
  end

  // The cable delay is held from the job start, so the retune angle
  // multiplier does not start at the configuration register.
  logic [23:0] cable_delay;

  always_ff @(posedge clk) begin
    if (job.start) begin
      cable_delay <= job.cfg.delay;
    end
  end

  // CANDIDATES
  logic                                     cands_busy;
  logic        [NUM_SLOTS-1:0]              clear;
  logic        [NUM_SLOTS-1:0]              best_valid;
  logic        [NUM_SLOTS-1:0][ FREQ_W-1:0] best_drift;
  logic        [NUM_SLOTS-1:0][ FREQ_W-1:0] best_size;
  cand_flags_t [NUM_SLOTS-1:0]              best_flags;
  logic        [NUM_SLOTS-1:0][       15:0] best_angle;
  logic        [NUM_SLOTS-1:0][COUNT_W-1:0] cand_count;
  logic                                     tracking;

  lr_track_cand #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_cand (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush || job.start),
      .step      (job.desc.step),
      .delay     (cable_delay),
      .ref_freq  (ref_freq),
      .ref_angle (ref_angle),
      .cand_valid(tracking && cands.valid && cands.ready),
      .cand_freq (cands.data.freq),
      .cand_frac (cands.data.frac),
      .cand_depth(cands.data.depth),
      .cand_slot (cands.data.slot),
      .cand_flags(cands.data.flags),
      .clear     (clear),
      .busy      (cands_busy),
      .best_valid(best_valid),
      .best_drift(best_drift),
      .best_size (best_size),
      .best_flags(best_flags),
      .best_angle(best_angle),
      .count     (cand_count)
  );

  // STATE
  track_state_e                 state;
  logic         [   SLOT_W-1:0] walk;  // slot being decided, requested or recorded
  logic         [          3:0] span_count;
  logic         [   FREQ_W-1:0] step_shift;
  logic         [ POINTS_W-1:0] points_shift;
  logic         [   FREQ_W-1:0] half_span;  // floor(P / 2) * step
  logic         [   FREQ_W-1:0] span;  // P * step
  logic                         pass_end;
  logic                         pass_drop;
  logic         [NUM_SLOTS-1:0] unlock_seen;
  logic         [NUM_SLOTS-1:0] measuring;  // slots with a window in this pass
  logic         [NUM_SLOTS-1:0] marked;  // slots with a window in the next pass
  logic         [NUM_SLOTS-1:0] wide;  // the slot's latest window is a wide one
  logic         [NUM_SLOTS-1:0] remeasured;
  outcome_e     [NUM_SLOTS-1:0] outcome;
  logic         [NUM_SLOTS-1:0] unlock_lost;
  logic         [NUM_SLOTS-1:0] drop_lost;
  logic         [NUM_SLOTS-1:0] chosen;
  logic         [NUM_SLOTS-1:0] later_marked;
  logic         [NUM_SLOTS-1:0] later_slots;
  logic         [   SLOT_W-1:0] next_marked;
  logic         [   SLOT_W-1:0] next_slot;
  logic                         any_later_marked;
  logic                         any_later_slot;
  logic         [SLOT_BITS-1:0] slot_index;

  assign tracking   = (state != TRACK_IDLE) && (state != TRACK_END);
  assign slot_index = walk[SLOT_BITS-1:0];

  // NEXT SLOT SEARCH
  // Marked slots and job slots above the current one, lowest first.
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      later_marked[slot] = marked[slot] && (SLOT_W'(slot) > walk);
      later_slots[slot]  = job_slots[slot] && (SLOT_W'(slot) > walk);
    end
    next_marked = '0;
    next_slot   = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (later_marked[slot]) begin
        next_marked = SLOT_W'(slot);
      end
      if (later_slots[slot]) begin
        next_slot = SLOT_W'(slot);
      end
    end
    any_later_marked = (later_marked != '0);
    any_later_slot   = (later_slots != '0);
  end

  // DECISION OF ONE SLOT
  outcome_e natural;
  logic     decide;

  assign decide = (state == TRACK_DECIDE) && measuring[slot_index];

  always_comb begin
    if (!best_valid[slot_index] || (best_size[slot_index] > job.cfg.capture_range)) begin
      natural = OUTCOME_LOST;
    end else if (best_size[slot_index] < job.cfg.retune_threshold) begin
      natural = OUTCOME_HOLD;
    end else begin
      natural = OUTCOME_RETUNE;
    end
  end

  // WINDOW REQUEST
  window_t request;
  logic    request_valid;

  assign window.valid = request_valid;
  assign window.data  = request;

  // RECORD
  logic        [         1:0] beat;
  logic        [        63:0] word1;
  logic        [        63:0] word2;
  logic        [        15:0] record_info;
  logic        [  FREQ_W-1:0] new_freq;
  logic        [        15:0] new_angle;
  outcome_e                   record_outcome;
  rec_header_t                header;
  logic                       record_valid;
  logic                       record_last;
  logic                       record_take;
  logic        [OFFSET_W-1:0] head_mark;  // report ring head before the record
  logic                       landed;
  logic                       fit_start;
  logic                       fit_valid;
  rec_beat_t                  fit_data;
  logic                       fit_done;

  always_comb begin
    header        = '0;
    header.kind   = REC_TRACK;
    header.length = 8'(REC_TRACK_WORDS);
    header.tag    = job.desc.tag;
    header.aux    = 8'(walk);
    header.info   = record_info;
  end

  // The head moves only after the record's last OKAY, and never by zero bytes
  assign landed = (state == TRACK_LANDING) && report_idle && (report_head != head_mark);

  assign record_last = (beat == 2'(REC_TRACK_WORDS - 1));
  assign record_take = record_valid && records.ready;
  assign records.valid = record_valid || fit_valid;
  always_comb begin
    if (fit_valid) begin
      records.data = fit_data;
    end else begin
      records.data.last = record_last;
      case (beat)
        2'd0:    records.data.data = 64'(header);
        2'd1:    records.data.data = word1;
        default: records.data.data = word2;
      endcase
    end
  end

  // FIT RECORDS
  assign fit_start = (state == TRACK_LANDING) && landed && !any_later_slot && job.desc.fit;

  lr_track_fit #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_fit (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush || job.start),
      .start       (fit_start),
      .job_slots   (job_slots),
      .tag         (job.desc.tag),
      .fit         (fit),
      .record_valid(fit_valid),
      .record_ready(records.ready),
      .record_data (fit_data),
      .done        (fit_done)
  );

  // COMMIT
  // A retune is committed once its record is in memory. The DMA engine moves
  // no head from the halt cycle on, so a record found in memory in the halt
  // cycle landed before it and is committed too.
  always_comb begin
    tone_table.commit = landed && (record_outcome == OUTCOME_RETUNE);
    tone_table.commit_slot = walk;
    tone_table.commit_entry = '0;
    tone_table.commit_entry.freq = new_freq;
    tone_table.commit_entry.amp = ref_amp[slot_index];
    tone_table.commit_entry.angle = new_angle;
    tone_table.commit_entry.threshold = ref_threshold[slot_index];
  end

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state        <= TRACK_IDLE;
      walk         <= '0;
      span_count   <= '0;
      step_shift   <= '0;
      points_shift <= '0;
      half_span    <= '0;
      span         <= '0;
      pass_end     <= 1'b0;
      pass_drop    <= 1'b0;
      unlock_seen  <= '0;
      measuring    <= '0;
      marked       <= '0;
      wide         <= '0;
      remeasured   <= '0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        outcome[slot] <= OUTCOME_HOLD;
      end
      unlock_lost    <= '0;
      drop_lost      <= '0;
      chosen         <= '0;
      clear          <= '0;
      request        <= '0;
      request_valid  <= 1'b0;
      beat           <= '0;
      record_info    <= '0;
      new_freq       <= '0;
      new_angle      <= '0;
      record_outcome <= OUTCOME_HOLD;
      record_valid   <= 1'b0;
      head_mark      <= '0;
      done           <= 1'b0;
    end else if (job.start) begin
      state        <= (job.desc.kind == JOB_TRACK) ? TRACK_SPAN : TRACK_IDLE;
      walk         <= '0;
      span_count   <= '0;
      step_shift   <= job.desc.step;
      points_shift <= job.desc.points;
      half_span    <= '0;
      span         <= '0;
      pass_end     <= 1'b0;
      pass_drop    <= 1'b0;
      unlock_seen  <= '0;
      measuring    <= job.desc.slot_mask[NUM_SLOTS-1:0];
      marked       <= '0;
      wide         <= '0;
      remeasured   <= '0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        outcome[slot] <= OUTCOME_HOLD;
      end
      unlock_lost   <= '0;
      drop_lost     <= '0;
      chosen        <= '0;
      clear         <= '0;
      request_valid <= 1'b0;
      record_valid  <= 1'b0;
      done          <= 1'b0;
    end else begin
      clear <= '0;
      done  <= 1'b0;

      // Pass events, latched until the pass is decided
      if (tracking && chain_done) begin
        pass_end <= 1'b1;
      end
      if (tracking && cand_overflow) begin
        pass_drop <= 1'b1;
      end
      if (tracking && points.valid && points.ready && points.data.word.flags.unlock) begin
        unlock_seen[points.data.slot[SLOT_BITS-1:0]] <= 1'b1;
      end

      case (state)
        // Shift and add, one bit of P per cycle, to avoid a wide multiplier
        TRACK_SPAN: begin
          if (points_shift[0]) begin
            span <= span + step_shift;
          end
          if (points_shift[1]) begin
            half_span <= half_span + step_shift;
          end
          step_shift   <= step_shift << 1;
          points_shift <= points_shift >> 1;
          span_count   <= span_count + 1'b1;
          if (span_count == 4'(POINTS_W - 1)) begin
            state <= TRACK_PASS;
          end
        end

        TRACK_PASS: begin
          if (pass_end) begin
            state <= TRACK_DRAIN;
          end
        end

        // Candidates taken before chain_done may still be in the pipeline
        TRACK_DRAIN: begin
          if (!cands_busy) begin
            state <= TRACK_DECIDE;
            walk  <= '0;
          end
        end

        TRACK_DECIDE: begin
          if (decide) begin
            chosen[slot_index] <= best_valid[slot_index];
            if (unlock_seen[slot_index]) begin
              if (!remeasured[slot_index]) begin
                marked[slot_index]     <= 1'b1;
                remeasured[slot_index] <= 1'b1;
              end else begin
                outcome[slot_index]     <= OUTCOME_LOST;
                unlock_lost[slot_index] <= 1'b1;
              end
            end else if (pass_drop && (natural != OUTCOME_HOLD)) begin
              outcome[slot_index]   <= OUTCOME_LOST;
              drop_lost[slot_index] <= 1'b1;
            end else if ((natural == OUTCOME_LOST) && !wide[slot_index]) begin
              marked[slot_index] <= 1'b1;
              wide[slot_index]   <= 1'b1;
            end else begin
              outcome[slot_index] <= natural;
            end
          end
          if (walk == SLOT_W'(NUM_SLOTS - 1)) begin
            state <= TRACK_REQUEST_FORM;
            walk  <= '0;
          end else begin
            walk <= walk + 1'b1;
          end
        end

        // The marked slots start their next window from nothing
        TRACK_REQUEST_FORM: begin
          if (marked == '0) begin
            state <= TRACK_RECORD_FORM;
          end else begin
            state       <= TRACK_REQUEST;
            clear       <= marked;
            unlock_seen <= unlock_seen & ~marked;
            pass_drop   <= 1'b0;
            pass_end    <= 1'b0;
            measuring   <= '0;
            walk        <= marked[0] ? '0 : next_marked;
          end
        end

        TRACK_REQUEST: begin
          if (!request_valid) begin
            request_valid        <= 1'b1;
            request              <= '0;
            request.slot         <= walk;
            request.repeats_log2 <= job.desc.repeats_log2;
            request.last         <= !any_later_marked;
            if (wide[slot_index]) begin
              request.start  <= ref_freq[slot_index] - span;
              request.points <= job.desc.points << 1;
            end else begin
              request.start  <= ref_freq[slot_index] - half_span;
              request.points <= job.desc.points;
            end
          end else if (window.ready) begin
            request_valid <= 1'b0;
            measuring[slot_index] <= 1'b1;
            if (any_later_marked) begin
              walk <= next_marked;
            end else begin
              marked <= '0;
              state  <= TRACK_PASS;
            end
          end
        end

        // One record at a time, each presented to an idle report ring
        TRACK_RECORD_FORM: begin
          if (!job_slots[slot_index]) begin
            if (any_later_slot) begin
              walk <= next_slot;
            end else begin
              state <= TRACK_DONE;
            end
          end else if (report_idle) begin
            state <= TRACK_RECORD;
            beat <= '0;
            record_valid <= 1'b1;
            head_mark <= report_head;
            record_outcome <= outcome[slot_index];
            record_info <= '0;
            record_info[1:0] <= 2'(outcome[slot_index]);
            record_info[2] <= wide[slot_index];
            record_info[3] <= remeasured[slot_index];
            record_info[4] <= unlock_lost[slot_index];
            record_info[5] <= drop_lost[slot_index];
            record_info[6] <= chosen[slot_index];
            if (outcome[slot_index] == OUTCOME_RETUNE) begin
              new_freq  <= ref_freq[slot_index] + best_drift[slot_index];
              new_angle <= best_angle[slot_index];
            end else begin
              new_freq  <= ref_freq[slot_index];
              new_angle <= ref_angle[slot_index];
            end
          end
        end

        TRACK_RECORD: begin
          if (record_take) begin
            beat <= beat + 1'b1;
            if (record_last) begin
              record_valid <= 1'b0;
              state        <= TRACK_LANDING;
            end
          end
        end

        // A failed write leaves the head in place, and the halt that follows ends the wait
        TRACK_LANDING: begin
          if (landed) begin
            if (any_later_slot) begin
              state <= TRACK_RECORD_FORM;
              walk  <= next_slot;
            end else if (job.desc.fit) begin
              state <= TRACK_FIT;
            end else begin
              state <= TRACK_END;
              done  <= 1'b1;
            end
          end
        end

        TRACK_FIT: begin
          if (fit_done) begin
            state <= TRACK_END;
            done  <= 1'b1;
          end
        end

        TRACK_DONE: begin
          done  <= 1'b1;
          state <= TRACK_END;
        end

        default: ;
      endcase
    end
  end

  // RECORD BODY
  always_comb begin
    word1 = {new_freq, ref_freq[slot_index]};
    word2 = '0;
    word2[63:48] = new_angle;
    word2[46:40] = cand_count[slot_index];
    if (chosen[slot_index]) begin
      word2[39:32] = best_flags[slot_index];
      word2[31:0]  = best_drift[slot_index];
    end
  end

endmodule
