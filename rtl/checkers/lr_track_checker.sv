// Assertions on the tracking unit's decisions, records, commits and window requests.
module lr_track_checker
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        start,
    input logic                        halt,
    input logic                        active,
    input logic                        track_kind,
    input logic                        fit_kind,
    input logic        [NUM_SLOTS-1:0] slot_mask,
    input logic        [ POINTS_W-1:0] points_desc,
    input logic        [    TAG_W-1:0] tag,
    input tone_entry_t [NUM_SLOTS-1:0] table_active,
    input logic                        chain_done,
    input logic                        window_valid,
    input logic                        window_ready,
    input window_t                     window_data,
    input logic                        record_valid,
    input logic                        record_ready,
    input rec_beat_t                   record_data,
    input logic                        commit,
    input logic        [   SLOT_W-1:0] commit_slot,
    input tone_entry_t                 commit_entry,
    input logic                        report_idle,
    input logic        [         23:0] report_head,
    input logic                        fit_idle,
    input logic                        done
);

  localparam int unsigned SLOT_BITS = $clog2(NUM_SLOTS);

  // Checks start after the first reset, because a clock edge may come before
  // it in simulation and the state is random until then.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // JOB STATE
  logic                             in_track;
  logic        [NUM_SLOTS-1:0]      job_slots;
  tone_entry_t [NUM_SLOTS-1:0]      start_entry;
  logic        [NUM_SLOTS-1:0]      recorded;
  logic        [NUM_SLOTS-1:0][1:0] requests;
  logic                             any_record;
  logic        [   SLOT_W-1:0]      last_record_slot;
  logic                             pass_open;  // a request was taken since the last pass end
  logic                             pass_closed;  // the pass's last request was taken
  logic        [   SLOT_W-1:0]      last_request_slot;
  logic        [          2:0]      beat;
  logic        [         63:0]      word1;
  logic                             record_take;
  logic                             window_take;
  logic                             record_end;
  rec_header_t                      beat_header;
  logic        [   SLOT_W-1:0]      record_slot;
  logic        [         15:0]      info;
  logic        [         31:0]      drift;
  logic        [         15:0]      angle;
  logic        [         23:0]      head_mark;  // report ring head at the record's first beat
  logic                             landing;  // the last record is not in memory yet
  logic                             landed;
  logic                             halted;
  logic                             in_fit;
  logic                             fit_record;  // the record being taken is a FIT record
  logic                             beat_fit;  // this beat belongs to a FIT record
  logic                             tracks_landed;  // every TRACK record of the job is in memory
  logic                             idle_seen;  // the fit was idle after the last TRACK record landed
  logic        [NUM_SLOTS-1:0]      fitted;  // slots with a FIT record
  logic                             any_fit;
  logic        [   SLOT_W-1:0]      last_fit_slot;
  logic                             finished;  // done was given
  logic                             fits_left;  // a masked slot above the last FIT record has none yet

  assign record_take = record_valid && record_ready;
  assign window_take = window_valid && window_ready;
  assign record_end = record_take && record_data.last;
  assign beat_header = rec_header_t'(record_data.data);
  assign drift = record_data.data[31:0];
  assign landed = landing && report_idle && (report_head != head_mark);
  assign beat_fit = (beat == '0) ? (beat_header.kind == REC_FIT) : fit_record;
  assign tracks_landed = in_track && (recorded == job_slots) && !landing;

  always_comb begin
    fits_left = 1'b0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (job_slots[slot] && (SLOT_W'(slot) > record_slot)) begin
        fits_left = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || halt || start) begin
      in_track          <= start && track_kind;
      job_slots         <= slot_mask;
      start_entry       <= table_active;
      recorded          <= '0;
      requests          <= '0;
      any_record        <= 1'b0;
      last_record_slot  <= '0;
      pass_open         <= 1'b0;
      pass_closed       <= 1'b0;
      last_request_slot <= '0;
      beat              <= '0;
      fit_record        <= 1'b0;
      in_fit            <= start && track_kind && fit_kind;
      idle_seen         <= 1'b0;
      fitted            <= '0;
      any_fit           <= 1'b0;
      last_fit_slot     <= '0;
      finished          <= 1'b0;
      record_slot       <= '0;
      info              <= '0;
      word1             <= '0;
      angle             <= '0;
      head_mark         <= '0;
      landing           <= 1'b0;
    end else begin
      if (chain_done) begin
        pass_open   <= 1'b0;
        pass_closed <= 1'b0;
      end
      if (window_take) begin
        pass_open <= 1'b1;
        pass_closed <= window_data.last;
        last_request_slot <= window_data.slot;
        requests[window_data.slot[SLOT_BITS-1:0]] <= requests[window_data.slot[SLOT_BITS-1:0]] + 1'b1;
      end
      if (tracks_landed && fit_idle) begin
        idle_seen <= 1'b1;
      end
      if (done) begin
        finished <= 1'b1;
      end
      if (record_take) begin
        beat <= record_data.last ? '0 : beat + 1'b1;
        if (beat == '0) begin
          fit_record  <= (beat_header.kind == REC_FIT);
          record_slot <= beat_header.aux[SLOT_W-1:0];
          if (beat_header.kind != REC_FIT) begin
            info      <= beat_header.info;
            head_mark <= report_head;
          end
        end
        if ((beat == 3'd1) && !beat_fit) begin
          word1 <= record_data.data;
        end
      end
      if (landed) begin
        landing <= 1'b0;
      end
      if (record_end && beat_fit) begin
        fitted[record_slot[SLOT_BITS-1:0]] <= 1'b1;
        any_fit <= 1'b1;
        last_fit_slot <= record_slot;
      end
      if (record_end && !beat_fit) begin
        landing <= 1'b1;
        angle <= record_data.data[63:48];
        recorded[record_slot[SLOT_BITS-1:0]] <= 1'b1;
        any_record <= 1'b1;
        last_record_slot <= record_slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      halted <= 1'b0;
    end else if (halt) begin
      halted <= 1'b1;
    end
  end

  // ONE DECISION PER SLOT
  a_record_header :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_take && (beat == '0) && !beat_fit |-> (beat_header.kind == REC_TRACK) &&
      (beat_header.length == 8'd3) && (beat_header.tag == tag) && (beat_header.seq == '0) &&
      !record_data.last);

  a_record_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_end && !beat_fit |-> (beat == 3'd2) && job_slots[record_slot[SLOT_BITS-1:0]] &&
      !recorded[record_slot[SLOT_BITS-1:0]] && (!any_record || (record_slot > last_record_slot)));

  a_record_after_windows :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_take |-> !pass_open && !window_valid);

  a_done_after_records :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) done |-> in_track && (recorded == job_slots) && !landing && (!in_fit || (fitted == job_slots)));

  // One record at a time, the next only once the last is in memory
  a_record_on_idle_ring :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_valid |-> !landing && (beat_fit || !$rose(
      record_valid
  ) || $past(
      report_idle
  )));

  // OUTCOMES
  a_outcome_code :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_end && !beat_fit |-> (info[1:0] != 2'd3) && (info[15:7] == '0));

  a_retune_clean :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_end && !beat_fit && (info[1:0] == 2'd1) |-> info[6] && !info[4] && !info[5] &&
      (word1[63:32] == word1[31:0] + drift));

  a_keep_frequency :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_end && !beat_fit && (info[1:0] != 2'd1) |-> (word1[63:32] == word1[31:0]));

  a_lost_flags :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_end && !beat_fit && (info[4] || info[5]) |-> (info[1:0] == 2'd2));

  a_old_frequency :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_end && !beat_fit |-> (word1[31:0] == start_entry[record_slot[SLOT_BITS-1:0]].freq));

  // A lost without an unlock or a dropped candidate comes only after a wide re-search
  a_lost_after_wide :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_end && !beat_fit && (info[1:0] == 2'd2) && !info[4] && !info[5] |-> info[2]);

  a_unlock_again :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_end && !beat_fit && info[4] |-> info[3]);

  // FIT RECORDS
  // A fit job writes one FIT record per masked slot, in ascending order, after
  // its last TRACK record has landed and the fit has gone idle.
  a_fit_header :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_take && (beat == '0) && beat_fit |-> in_fit && tracks_landed && idle_seen &&
      (beat_header.length == 8'(REC_FIT_WORDS)) && (beat_header.tag == tag) &&
      (beat_header.seq == '0) && (beat_header.info[15:10] == '0) &&
      (32'(beat_header.aux) < NUM_SLOTS) && !record_data.last);

  a_fit_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_end && beat_fit |-> (beat == 3'(REC_FIT_WORDS - 1)) &&
      job_slots[record_slot[SLOT_BITS-1:0]] && !fitted[record_slot[SLOT_BITS-1:0]] &&
      (!any_fit || (record_slot > last_fit_slot)));

  // Every masked slot gets its record, so the next one is the lowest left
  a_fit_ascending :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_take && (beat == '0) && beat_fit |-> job_slots[beat_header.aux[SLOT_BITS-1:0]] &&
      ((job_slots & ~fitted & ((NUM_SLOTS'(1) << beat_header.aux[SLOT_BITS-1:0]) - 1'b1)) == '0));

  a_fit_unused_bits :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_take && beat_fit && (beat != '0) |->
      ((beat != 3'd1) || (record_data.data[63:59] == '0)) &&
      (((beat != 3'd4) && (beat != 3'd5)) || (record_data.data[63:56] == '0)) &&
      ((beat != 3'd6) || (record_data.data[7:0] == '0)));

  // The FIT records of a job follow each other without a gap
  a_fit_back_to_back :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_take && beat_fit && !(record_end && !fits_left) |=> record_valid);

  a_fit_hold :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_valid && !record_ready && beat_fit |=> record_valid && $stable(
      record_data
  ));

  a_fit_jobs_only :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_valid && (beat == '0) && (beat_header.kind == REC_FIT) |-> in_fit);

  a_nothing_after_done :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) finished |-> !record_valid && !done);

  // COMMITS
  a_commit_retune :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) commit |-> landed && (info[1:0] == 2'd1) && (commit_slot == record_slot));

  a_retune_commits :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) landed && (info[1:0] == 2'd1) |-> commit);

  a_commit_entry :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) commit |-> (commit_entry.freq == word1[63:32]) && (commit_entry.angle == angle) &&
      (commit_entry.amp == start_entry[commit_slot[SLOT_BITS-1:0]].amp) &&
      (commit_entry.threshold == start_entry[commit_slot[SLOT_BITS-1:0]].threshold));

  // WINDOW REQUESTS
  a_window_hold :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  ) || !$sampled(
      active
  )) window_valid && !window_ready |=> window_valid && $stable(
      window_data
  ));

  a_window_form :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) window_valid |-> in_track && job_slots[window_data.slot[SLOT_BITS-1:0]] &&
      ((window_data.points == points_desc) || (window_data.points == (points_desc << 1))) &&
      (window_data.points <= POINTS_W'(MAX_POINTS)) && (window_data.first_pos == '0) &&
      (window_data.first_step == '0) && (requests[window_data.slot[SLOT_BITS-1:0]] != 2'd2));

  a_window_order :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) window_take |-> !pass_closed && (!pass_open || (window_data.slot > last_request_slot)));

  // TRACK JOBS ONLY
  a_track_only :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) !in_track |-> !window_valid && !record_valid && !commit && !done);

  a_halt_quiet :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  )) halt |=> !window_valid && !record_valid && !commit && !done);

  // HALT
  // Nothing of the job follows its halt. In the halt cycle a retune is
  // committed exactly when its record is found in memory.
  a_halt_commit :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(rst_n))
                   halt |-> (commit == (landed && (info[1:0] == 2'd1))));

  a_halt_ends_records :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  )) halted |-> !record_valid && !commit && !done && !window_valid);

endmodule

bind lr_track lr_track_checker #(
    .NUM_SLOTS(NUM_SLOTS)
) u_track_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (job.start),
    .halt        (job.halt),
    .active      (job.active),
    .track_kind  (job.desc.kind == JOB_TRACK),
    .fit_kind    (job.desc.fit),
    .slot_mask   (job.desc.slot_mask[NUM_SLOTS-1:0]),
    .points_desc (job.desc.points),
    .tag         (job.desc.tag),
    .table_active(tone_table.active),
    .chain_done  (chain_done),
    .window_valid(window.valid),
    .window_ready(window.ready),
    .window_data (window.data),
    .record_valid(records.valid),
    .record_ready(records.ready),
    .record_data (records.data),
    .commit      (tone_table.commit),
    .commit_slot (tone_table.commit_slot),
    .commit_entry(tone_table.commit_entry),
    .report_idle (report_idle),
    .report_head (report_head),
    .fit_idle    (fit.idle),
    .done        (done)
);
