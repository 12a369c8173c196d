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
  logic        [          1:0]      beat;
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

  assign record_take = record_valid && record_ready;
  assign window_take = window_valid && window_ready;
  assign record_end = record_take && record_data.last;
  assign beat_header = rec_header_t'(record_data.data);
  assign drift = record_data.data[31:0];
  assign landed = landing && report_idle && (report_head != head_mark);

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
      if (record_take) begin
        beat <= record_data.last ? '0 : beat + 1'b1;
        if (beat == '0) begin
          record_slot <= beat_header.aux[SLOT_W-1:0];
          info        <= beat_header.info;
          head_mark   <= report_head;
        end
        if (beat == 2'd1) begin
          word1 <= record_data.data;
        end
      end
      if (landed) begin
        landing <= 1'b0;
      end
      if (record_end) begin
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
  )) record_take && (beat == '0) |-> (beat_header.kind == REC_TRACK) && (beat_header.length == 8'd3)
      && (beat_header.tag == tag) && (beat_header.seq == '0) && !record_data.last);

  a_record_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_end |-> (beat == 2'd2) && job_slots[record_slot[SLOT_BITS-1:0]] &&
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
  )) done |-> in_track && (recorded == job_slots) && !landing);

  // One record at a time, the next only once the last is in memory
  a_record_on_idle_ring :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_valid |-> !landing && (!$rose(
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
  )) record_end |-> (info[1:0] != 2'd3) && (info[15:7] == '0));

  a_retune_clean :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_end && (info[1:0] == 2'd1) |-> info[6] && !info[4] && !info[5] &&
      (word1[63:32] == word1[31:0] + drift));

  a_keep_frequency :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_end && (info[1:0] != 2'd1) |-> (word1[63:32] == word1[31:0]));

  a_lost_flags :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_end && (info[4] || info[5]) |-> (info[1:0] == 2'd2));

  a_old_frequency :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_end |-> (word1[31:0] == start_entry[record_slot[SLOT_BITS-1:0]].freq));

  // A lost without an unlock or a dropped candidate comes only after a wide re-search
  a_lost_after_wide :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_end && (info[1:0] == 2'd2) && !info[4] && !info[5] |-> info[2]);

  a_unlock_again :
  assert property (@(posedge clk) disable iff (!reset_seen || !$sampled(
      rst_n
  ) || $sampled(
      halt
  )) record_end && info[4] |-> info[3]);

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
    .done        (done)
);
