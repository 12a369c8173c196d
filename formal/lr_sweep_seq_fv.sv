// Formal harness of the sweep sequencer with a demodulator dump model and a free verdict source.
module lr_sweep_seq_fv
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 2,
    parameter int unsigned LANES = 2,
    parameter int unsigned POINTS = 2,
    parameter int unsigned SLOT_MASK = 3,
    parameter bit TRACK = 1'b0,
    parameter int unsigned DWELL = 64,
    parameter int unsigned SETTLE = 0,
    parameter int unsigned GOAL = 0,  // 0 checks the properties, else states a goal as unreachable
    localparam int unsigned SLOT_BITS = $clog2(NUM_SLOTS)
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
    input logic         points_ready,
    input logic         records_ready,
    input logic         plan_ready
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

  // DESCRIPTOR
  // Fixed per proof, because free descriptor fields make every step of the
  // unrolled model far slower without adding orderings to check.
  desc_t desc;

  always_comb begin
    desc = '0;
    desc.kind = TRACK ? JOB_TRACK : JOB_SEARCH;
    desc.slot_mask = MAX_SLOTS'(SLOT_MASK);
    desc.points = POINTS_W'(POINTS);
    desc.start = 32'h0100_0000;
    desc.step = 32'h0001_0000;
    desc.settle = SETTLE_W'(SETTLE);
    desc.dwell = DWELL_W'(DWELL);
    desc.tag = 8'h5a;
  end

  // JOB SOURCE
  // One job starts right after reset and may be halted at any time. Starting
  // it at a fixed cycle loses nothing, because the unit holds no state
  // between reset and start, and it keeps the unrolled search small.
  logic active;
  logic second_cycle = 1'b0;

  always_ff @(posedge clk) begin
    second_cycle <= first_cycle;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (start) begin
      active <= 1'b1;
    end else if (halt) begin
      active <= 1'b0;
    end
  end

  always_comb begin
    if (!first_cycle) begin
      assume (rst_n);
      assume (start == second_cycle);
      assume (!(halt && !active));
      // acknowledge only while a verdict is requested, with a defined verdict
      assume (!verdict_ack || verdict.req);
      assume (verdict_value <= VERDICT_ABORT);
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
  // No re-search window, so the proof covers the job's own sweep
  assign windows.valid = 1'b0;
  assign windows.data = '0;

  logic desc_error;

  lr_sweep_seq #(
      .NUM_SLOTS(NUM_SLOTS),
      .LANES(LANES)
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

  // DEMODULATOR DUMP MODEL
  // After a dump, one point per requested slot leaves in ascending slot
  // order, one a cycle, two cycles later. The demodulator's own flags are
  // free; the mantissas are zero, because the sequencer only stores and
  // forwards them.
  logic flush;
  logic [NUM_SLOTS-1:0] pending;
  logic [SLOT_BITS-1:0] next_slot;
  logic stage_valid;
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
    dump.data.word.flags.adc_over <= dump_flags.adc_over;
    dump.data.word.flags.dac_clip <= dump_flags.dac_clip;
    dump.data.word.flags.gap <= dump_flags.gap;
  end

  assign demod.busy = (pending != '0) || stage_valid || dump.valid;

  // JOB SHAPE
  logic [  SLOT_W:0] mask_count;
  logic [  SLOT_W:0] slot_count;
  logic [      15:0] total;
  logic [SLOT_W-1:0] top_slot;
  logic              track;

  assign track = (desc.kind == JOB_TRACK);

  always_comb begin
    mask_count = '0;
    top_slot   = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      mask_count = mask_count + (SLOT_W + 1)'(desc.slot_mask[slot]);
      if (desc.slot_mask[slot]) begin
        top_slot = SLOT_W'(slot);
      end
    end
  end

  assign slot_count = (desc.comb && !track) ? mask_count : (SLOT_W + 1)'(1);
  assign total = (track ? 16'(mask_count) : 16'(slot_count)) * 16'(desc.points);

  // POINT ACCOUNTING
  logic              accept;
  logic [      15:0] released;
  logic [STEP_W-1:0] next_step;
  logic [SLOT_W-1:0] next_pos;
  logic [      15:0] allowed;  // points of segments with a release verdict
  logic [      15:0] segment_steps;
  logic              release_verdict;
  logic              sweep_ended;

  assign accept = points.valid && points.ready;
  assign segment_steps = ((16'(verdict.seg.index) + 1'b1) * 16'(SEG_STEPS) > 16'(desc.points)) ?
      16'(desc.points) - 16'(verdict.seg.index) * 16'(SEG_STEPS) : 16'(SEG_STEPS);
  assign release_verdict = verdict.ack && ((verdict.verdict == VERDICT_RELEASE) ||
      (verdict.verdict == VERDICT_RELEASE_CLIPPED) || (verdict.verdict == VERDICT_RELEASE_GAP));

  always_ff @(posedge clk) begin
    if (!rst_n || halt || start) begin
      released    <= '0;
      next_step   <= '0;
      next_pos    <= '0;
      allowed     <= '0;
      sweep_ended <= 1'b0;
    end else begin
      if (release_verdict) begin
        allowed <= allowed + 16'(slot_count) * segment_steps;
      end
      if (accept) begin
        released <= released + 1'b1;
        if (points.data.sweep_last) begin
          sweep_ended <= 1'b1;
        end
        if ({1'b0, next_pos} == slot_count - 1'b1) begin
          next_pos  <= '0;
          next_step <= ({1'b0, next_step} == desc.points - 1'b1) ? '0 : next_step + 1'b1;
        end else begin
          next_pos <= next_pos + 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  logic checking;

  assign checking = !first_cycle && rst_n && !halt;

  always_comb begin
    if (GOAL == 0 && checking) begin
      // nothing is offered after the last point of the sweep
      assert (!(sweep_ended && points.valid));
    end
    if (GOAL == 0 && checking && accept) begin
      // points leave in sweep order, so none is lost or sent twice
      assert (points.data.step == next_step);
      assert (points.data.slot_pos == next_pos);
      // never ahead of the verdicts that released their segments
      assert (released < allowed);
      // the sweep ends after exactly K*P points, with its last flags in place
      assert (!points.data.sweep_last || (released + 1'b1 == total));
      assert (points.data.last == ({1'b0, points.data.step} == desc.points - 1'b1));
      assert (points.data.sweep_last == (points.data.last &&
          ({1'b0, points.data.slot_pos} == slot_count - 1'b1) &&
          (!track || (points.data.slot == top_slot))));
    end
  end

  // REACHABILITY
  // The engines here prove safety only, so each goal is claimed unreachable
  // and its proof task expects that claim to fail with a trace.
  logic goal_hit;

  always_comb begin
    case (GOAL)
      1: goal_hit = accept && points.data.sweep_last;
      2: goal_hit = accept && points.data.sweep_last && points.data.word.flags.retried;
      3: goal_hit = accept && points.data.sweep_last && points.data.word.flags.flagged;
      default: goal_hit = 1'b0;
    endcase
  end

  always_comb begin
    if (GOAL != 0 && checking) begin
      assert (!goal_hit);
    end
  end

endmodule
