// Sweep sequencer: steps the sweep tones, times the demodulator and releases checked segments.
module lr_sweep_seq
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned LANES = 4,
    parameter int unsigned SEGMENT_STEPS = SEG_STEPS,  // power of two, P <= 64 * SEGMENT_STEPS
    localparam int unsigned OUT_DEPTH = 4,
    localparam int unsigned OUT_W = $clog2(OUT_DEPTH + 1),
    // D_TONE of Sample path: a change on tone reaches the DAC port this many
    // cycles later. The tone generator's LATENCY, which is local to lr_tone_gen.
    localparam int unsigned D_TONE = 8
) (
    input logic clk,
    input logic rst_n,

           lr_job_if.unit          job,
           lr_tone_src_if.source   tone,
           lr_pulse_state_if.sink  pulse_state,
           lr_demod_ctrl_if.source demod,
           lr_stream_if.sink       dump,
    input  logic                   lo_locked,
           lr_verdict_if.requester verdict,
           lr_tone_table_if.reader tone_table,
           lr_stream_if.source     points,
           lr_stream_if.source     seg_records,
           lr_stream_if.source     ref_plan,
           lr_window_if.sequencer  window,
    output logic                   desc_error
);

  logic flush;
  logic start;

  // A job ends by halt or by its done, and both drop every state of the unit
  assign flush = job.halt || !(job.active || job.start);
  assign start = job.start && !job.halt;

  // JOB CONSTANTS
  logic                               setup_done;
  logic [  NUM_SLOTS-1:0]             slots;
  logic [       SLOT_W:0]             slot_count;
  logic [  NUM_SLOTS-1:0][SLOT_W-1:0] pos_slot;
  logic [  NUM_SLOTS-1:0][FREQ_W-1:0] offset;
  logic [           15:0]             total_points;
  logic [   SETTLE_W-1:0]             settle_cycles;
  logic [           15:0]             dwell_cycles;
  logic [SEG_INDEX_W-1:0]             last_segment;
  logic [            4:0]             last_steps;
  logic                               track;
  logic [     FREQ_W-1:0]             half_span;

  lr_sweep_setup #(
      .NUM_SLOTS    (NUM_SLOTS),
      .LANES        (LANES),
      .SEGMENT_STEPS(SEGMENT_STEPS)
  ) u_setup (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .start        (start),
      .kind         (job.desc.kind),
      .comb         (job.desc.comb),
      .repeats_log2 (job.desc.repeats_log2),
      .slot_mask    (job.desc.slot_mask[NUM_SLOTS-1:0]),
      .points       (job.desc.points),
      .step         (job.desc.step),
      .settle       (job.desc.settle),
      .dwell        (job.desc.dwell),
      .design_list  (job.desc.use_design_list),
      .tolerance    (job.cfg.tolerance),
      .fit          (job.desc.fit),
      .done         (setup_done),
      .error        (desc_error),
      .slots        (slots),
      .slot_count   (slot_count),
      .pos_slot     (pos_slot),
      .offset       (offset),
      .track        (track),
      .half_span    (half_span),
      .total_points (total_points),
      .settle_cycles(settle_cycles),
      .dwell_cycles (dwell_cycles),
      .last_segment (last_segment),
      .last_steps   (last_steps)
  );

  // RE-SEARCH WINDOWS
  logic                     window_waiting;
  logic                     window_go;
  logic                     window_mode;
  logic [       SLOT_W-1:0] window_slot;
  logic [       FREQ_W-1:0] window_start;
  logic                     window_final;
  logic [       SLOT_W-1:0] window_first_pos;
  logic [       STEP_W-1:0] window_first_step;
  logic [             15:0] window_count;
  logic [  SEG_INDEX_W-1:0] window_last_segment;
  logic [              4:0] window_last_steps;
  logic [REPEAT_LOG2_W-1:0] window_repeats;
  logic [     SETTLE_W-1:0] window_settle;
  logic [             15:0] window_dwell;

  lr_sweep_window #(
      .LANES        (LANES),
      .SEGMENT_STEPS(SEGMENT_STEPS)
  ) u_window (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .start        (start),
      .points       (job.desc.points),
      .settle       (job.desc.settle),
      .dwell        (job.desc.dwell),
      .total_points (total_points),
      .track        (track),
      .req_valid    (window.valid),
      .req_data     (window.data),
      .req_ready    (window.ready),
      .windows_on   (window_mode),
      .seg_waiting  (window_waiting),
      .plan_waiting (ref_plan.valid),
      .go           (window_go),
      .slot         (window_slot),
      .start_freq   (window_start),
      .final_window (window_final),
      .first_pos    (window_first_pos),
      .first_step   (window_first_step),
      .count        (window_count),
      .last_segment (window_last_segment),
      .last_steps   (window_last_steps),
      .repeats_log2 (window_repeats),
      .settle_cycles(window_settle),
      .dwell_cycles (window_dwell)
  );

  assign window.windows_on = window_mode;

  // STEP TIMER
  logic launch;
  logic cancel;
  logic timer_measuring;
  logic timer_dump;

  lr_sweep_timer #(
      .TONE_LATENCY(D_TONE)
  ) u_timer (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush || start),
      .launch       (launch),
      .cancel       (cancel),
      .settle_cycles(window_mode ? window_settle : settle_cycles),
      .dwell_cycles (window_mode ? window_dwell : dwell_cycles),
      .flag_first   (demod.flag_first),
      .flag_en      (demod.flag_en),
      .acc_first    (demod.acc_first),
      .acc_en       (demod.acc_en),
      .dump         (timer_dump),
      .measuring    (timer_measuring)
  );

  // SEGMENT STATE
  logic [  NUM_SLOTS-1:0]             meas_slots;
  logic [  NUM_SLOTS-1:0]             tone_on;
  logic [  NUM_SLOTS-1:0][FREQ_W-1:0] table_freq;
  logic [     SLOT_W-1:0]             release_slot;
  logic [     FREQ_W-1:0]             release_freq;
  logic                               release_final;
  logic                               release_window_end;
  logic [            7:0]             record_aux;
  logic [  NUM_SLOTS-1:0][FREQ_W-1:0] tone_freq;
  logic [    ATTEN_W-1:0]             atten;
  logic                               seg_begin;
  logic                               write_en;
  logic                               wr_bank;
  logic                               release_unlock;
  logic [            4:0]             rows_written;
  logic                               seg_clipped;
  logic                               seg_gap;
  logic [            1:0]             bank_free;
  logic                               release_seg;
  logic [            4:0]             release_steps;
  logic                               release_retried;
  logic                               release_flagged;
  logic [SEG_INDEX_W-1:0]             release_index;
  logic                               record_free;
  logic                               record_push;
  logic [           63:0]             record_body;

  lr_sweep_segment #(
      .NUM_SLOTS    (NUM_SLOTS),
      .SEGMENT_STEPS(SEGMENT_STEPS)
  ) u_segment (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (flush),
      .start              (start),
      .start_freq         (job.desc.start),
      .step_freq_word     (job.desc.step),
      .setup_done         (setup_done),
      .setup_error        (desc_error),
      .slots              (slots),
      .offset             (offset),
      .track              (track),
      .half_span          (half_span),
      .table_freq         (table_freq),
      .last_segment       (last_segment),
      .last_steps         (last_steps),
      .window_go          (window_go),
      .window_mode        (window_mode),
      .window_req_slot    (window_slot),
      .window_start       (window_start),
      .window_final       (window_final),
      .window_last_segment(window_last_segment),
      .window_last_steps  (window_last_steps),
      .window_waiting     (window_waiting),
      .quiet              (pulse_state.quiet),
      .lo_locked          (lo_locked),
      .launch             (launch),
      .cancel             (cancel),
      .timer_measuring    (timer_measuring),
      .timer_dump         (timer_dump),
      .meas_slots         (meas_slots),
      .tone_on            (tone_on),
      .tone_freq          (tone_freq),
      .atten              (atten),
      .seg_begin          (seg_begin),
      .write_en           (write_en),
      .wr_bank            (wr_bank),
      .rows_written       (rows_written),
      .seg_clipped        (seg_clipped),
      .seg_gap            (seg_gap),
      .bank_free          (bank_free),
      .release_seg        (release_seg),
      .release_steps      (release_steps),
      .release_retried    (release_retried),
      .release_flagged    (release_flagged),
      .release_unlock     (release_unlock),
      .release_index      (release_index),
      .release_slot       (release_slot),
      .release_freq       (release_freq),
      .release_final      (release_final),
      .release_window_end (release_window_end),
      .verdict_req        (verdict.req),
      .verdict_seg        (verdict.seg),
      .verdict_ack        (verdict.ack),
      .verdict            (verdict.verdict),
      .record_free        (record_free),
      .record_push        (record_push),
      .record_body        (record_body),
      .record_aux         (record_aux)
  );

  // SEGMENT BUFFER
  logic   [OUT_W-1:0] out_count;
  logic               out_push;
  point_t             out_point;

  lr_sweep_buffer #(
      .NUM_SLOTS    (NUM_SLOTS),
      .OUT_DEPTH    (OUT_DEPTH),
      .SEGMENT_STEPS(SEGMENT_STEPS)
  ) u_buffer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flush               (flush),
      .start               (start),
      .step_freq_word      (job.desc.step),
      .points              (job.desc.points),
      .pos_slot            (pos_slot),
      .slot_count          (slot_count),
      .offset              (offset),
      .track               (track),
      .window_mode         (window_mode),
      .seg_begin           (seg_begin),
      .write_en            (write_en),
      .wr_bank             (wr_bank),
      .dump_valid          (dump.valid),
      .dump_data           (dump.data),
      .rows_written        (rows_written),
      .seg_clipped         (seg_clipped),
      .seg_gap             (seg_gap),
      .bank_free           (bank_free),
      .release_seg         (release_seg),
      .release_steps       (release_steps),
      .release_retried     (release_retried),
      .release_flagged     (release_flagged),
      .release_unlock      (release_unlock),
      .release_index       (release_index),
      .release_slot        (release_slot),
      .release_freq        (release_freq),
      .release_final       (release_final),
      .release_window_end  (release_window_end),
      .release_window_first(window_mode && (release_index == '0)),
      .release_first_pos   (window_first_pos),
      .release_first_step  (window_first_step),
      .out_count           (out_count),
      .out_push            (out_push),
      .out_point           (out_point)
  );

  assign dump.ready = 1'b1;

  // RELEASE PACING
  lr_sweep_release #(
      .NUM_SLOTS(NUM_SLOTS),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_release (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush || start),
      .in_push  (out_push),
      .in_point (out_point),
      .count    (out_count),
      .out_valid(points.valid),
      .out_ready(points.ready),
      .out_point(points.data)
  );

  // SEGMENT RECORDS
  lr_sweep_record u_record (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush || start),
      .push     (record_push),
      .tag      (job.desc.tag),
      .index    (release_index),
      .aux      (record_aux),
      .body     (record_body),
      .free     (record_free),
      .out_valid(seg_records.valid),
      .out_ready(seg_records.ready),
      .out_beat (seg_records.data)
  );

  // TONES
  logic [NUM_SLOTS-1:0][AMP_W-1:0] amp;

  // Sweep amplitudes and track centres come from the tone table and are held for the job
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      amp        <= '0;
      table_freq <= '0;
    end else if (start) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        amp[slot]        <= tone_table.active[slot].amp;
        table_freq[slot] <= tone_table.active[slot].freq;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      tone.on[slot]    = tone_on[slot];
      tone.freq[slot]  = tone_freq[slot];
      tone.amp[slot]   = (tone_on[slot] && pulse_state.quiet) ? amp[slot] : '0;
      tone.atten[slot] = atten;
    end
  end

  // DEMODULATOR CONTROL
  assign demod.slots = meas_slots;
  assign demod.dump = timer_dump;
  assign demod.exp_adjust = EXP_W'(atten) -
      EXP_W'(window_mode ? window_repeats : job.desc.repeats_log2);

  // REFERENCE PLAN
  ref_plan_t plan;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ref_plan.valid <= 1'b0;
      plan           <= '0;
    end else if (start) begin
      ref_plan.valid <= 1'b0;
    end else if (setup_done && job.desc.divide && !track) begin
      ref_plan.valid  <= 1'b1;
      plan            <= '0;
      plan.base       <= job.desc.ref_base;
      plan.rec_slots  <= slot_count;
      plan.rec_points <= job.desc.points;
      plan.count      <= total_points;
    end else if (window_go && job.desc.divide && !track) begin
      ref_plan.valid  <= 1'b1;
      plan            <= '0;
      plan.base       <= job.desc.ref_base;
      plan.rec_slots  <= slot_count;
      plan.rec_points <= job.desc.points;
      plan.first_pos  <= window_first_pos;
      plan.first_step <= window_first_step;
      plan.count      <= window_count;
      plan.window     <= 1'b1;
    end else if (ref_plan.ready) begin
      ref_plan.valid <= 1'b0;
    end
  end

  assign ref_plan.data = plan;

endmodule
