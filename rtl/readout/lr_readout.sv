// Readout engine with pulse playback, weighted acquisition windows, discrimination and shot records.
module lr_readout
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,

           lr_job_if.unit                          job,
           lr_pulse_cmd_if.engine                  cmd,
           lr_tone_table_if.reader                 tone_table,
           lr_tone_src_if.source                   tone,
           lr_acq_if.source                        acq,
    output logic                   [NUM_SLOTS-1:0] busy,

    // Host loads of the envelope and weight memories
    input logic        host_mem_wr,
    input logic [ 1:0] host_mem_sel,
    input logic [15:0] host_mem_addr,
    input logic [31:0] host_mem_wdata,

    output logic [FB_MASK_W-1:0] fb_mask,
    output logic                 fb_valid,

           lr_stream_if.source records,
    output logic               shot_drop  // shot record dropped on a full queue
);

  localparam int unsigned ROW_W = NUM_SLOTS * WEIGHT_W;
  localparam int unsigned VALUE_W = 32;
  localparam int unsigned ROTATE_DELAY = 4;  // integral capture to the rotated value
  localparam logic [1:0] SELECT_ENVELOPE = 2'd0;
  localparam logic [1:0] SELECT_WEIGHT = 2'd1;

  logic halt;

  assign halt = job.halt;

  // COMMANDS
  logic                 play_active;
  logic                 acq_active;
  logic                 play_start;
  logic                 acq_start;
  logic [NUM_SLOTS-1:0] play_slots;
  logic [NUM_SLOTS-1:0] acq_slots;

  assign play_start = cmd.play && !play_active;
  assign acq_start  = cmd.acquire && !acq_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd.overlap <= 1'b0;
    end else begin
      cmd.overlap <= (cmd.play && play_active) || (cmd.acquire && acq_active);
    end
  end

  assign cmd.play_active = play_active;
  assign cmd.acq_active  = acq_active;

  // BUSY AND OWNERSHIP
  // An issued command busies its slots in its own cycle, so a tone entry
  // never becomes active between the issue and the capture below.
  logic [NUM_SLOTS-1:0] held;

  assign held = play_slots | acq_slots;
  assign busy = held | (play_start ? cmd.play_slots : '0) | (acq_start ? cmd.acq_slots : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tone.on <= '0;
    end else begin
      tone.on <= busy;
    end
  end

  assign tone.atten = '0;

  // ENTRY CAPTURE
  // The play's multipliers load the amplitude that the capture takes next,
  // into operand registers of their own.
  logic [NUM_SLOTS-1:0][AMP_W-1:0] entry_amp;
  logic [NUM_SLOTS-1:0][AMP_W-1:0] entry_amp_next;
  logic [NUM_SLOTS-1:0][     15:0] angle;
  logic [NUM_SLOTS-1:0][     31:0] threshold;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      entry_amp_next[slot] = held[slot] ? entry_amp[slot] : tone_table.active[slot].amp;
    end
  end

  always_ff @(posedge clk) begin
    entry_amp <= entry_amp_next;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (!held[slot]) begin
        tone.freq[slot] <= tone_table.active[slot].freq;
      end
      if (acq_start) begin
        angle[slot]     <= tone_table.active[slot].angle;
        threshold[slot] <= tone_table.active[slot].threshold;
      end
    end
  end

  // MEMORIES
  logic                  env_read;
  logic [ENV_ADDR_W-1:0] env_row;
  logic [     ROW_W-1:0] env_data;
  logic                  weight_read;
  logic [ENV_ADDR_W-1:0] weight_row;
  logic [     ROW_W-1:0] weight_data;

  lr_readout_mem #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_envelope (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (host_mem_wr && (host_mem_sel == SELECT_ENVELOPE)),
      .load_addr(host_mem_addr),
      .load_data(host_mem_wdata),
      .read     (env_read),
      .read_row (env_row),
      .read_data(env_data)
  );

  lr_readout_mem #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_weight (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (host_mem_wr && (host_mem_sel == SELECT_WEIGHT)),
      .load_addr(host_mem_addr),
      .load_data(host_mem_wdata),
      .read     (weight_read),
      .read_row (weight_row),
      .read_data(weight_data)
  );

  // PLAY
  lr_readout_play #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_play (
      .clk         (clk),
      .rst_n       (rst_n),
      .halt        (halt),
      .start       (play_start),
      .start_slots (cmd.play_slots),
      .start_row   (cmd.play_row),
      .start_length(cmd.play_length),
      .entry_amp   (entry_amp_next),
      .env_read    (env_read),
      .env_row     (env_row),
      .env_data    (env_data),
      .active      (play_active),
      .slots       (play_slots),
      .amp         (tone.amp)
  );

  // ACQUISITION
  logic result_valid;

  lr_readout_acq #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_acq (
      .clk         (clk),
      .rst_n       (rst_n),
      .halt        (halt),
      .start       (acq_start),
      .start_slots (cmd.acq_slots),
      .start_row   (cmd.acq_row),
      .start_delay (cmd.acq_delay),
      .start_length(cmd.acq_length),
      .ended       (result_valid),
      .weight_read (weight_read),
      .weight_row  (weight_row),
      .weight_data (weight_data),
      .active      (acq_active),
      .slots       (acq_slots),
      .acq         (acq)
  );

  // SHOT BOOKKEEPING
  logic [15:0] shot_count;
  logic [15:0] shot;
  logic        record_wanted;
  logic        result_expected;

  always_ff @(posedge clk) begin
    if (!rst_n || job.start) begin
      shot_count <= '0;
    end else if (acq_start) begin
      shot_count <= shot_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (acq_start) begin
      shot <= shot_count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      record_wanted <= 1'b0;
    end else if (acq_start) begin
      record_wanted <= cmd.acq_record;
    end else if (result_valid) begin
      record_wanted <= 1'b0;
    end
  end

  // Every slot is dumped at the end of a window, so the demodulator returns
  // a result on all slots at once, even for an empty slot set.
  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      result_expected <= 1'b0;
    end else if (acq.dump[0]) begin
      result_expected <= 1'b1;
    end else if (acq.result_valid != '0) begin
      result_expected <= 1'b0;
    end
  end

  // ANGLE PHASORS
  // Two oscillator lanes, shared by all slots, turn the captured angles into
  // unit phasors one slot each per cycle. The last phasor is held from the
  // cycle NUM_SLOTS / 2 + 3 after the issue, and the earliest result needs
  // it from cycle 11 on, when the rotation's operand registers take it.
  localparam int unsigned PHASOR_LANES = 2;
  localparam int unsigned PHASOR_STEPS = NUM_SLOTS / PHASOR_LANES;
  localparam int unsigned PHASOR_STEP_W = $clog2(PHASOR_STEPS + 1);
  localparam int unsigned PHASOR_DELAY = 2;  // lr_nco_lane from the queue's head register

  logic [PHASOR_STEP_W-1:0] phasor_step;
  logic [PHASOR_DELAY-1:0] phasor_valid;
  logic [PHASOR_DELAY-1:0][PHASOR_STEP_W-1:0] phasor_slot;
  logic signed [NUM_SLOTS-1:0][UNIT_W-1:0] angle_cos;
  logic signed [NUM_SLOTS-1:0][UNIT_W-1:0] angle_sin;
  logic signed [PHASOR_LANES-1:0][UNIT_W-1:0] lane_cos;
  logic signed [PHASOR_LANES-1:0][UNIT_W-1:0] lane_sin;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phasor_step  <= PHASOR_STEP_W'(PHASOR_STEPS);
      phasor_valid <= '0;
      phasor_slot  <= '0;
    end else begin
      if (acq_start) begin
        phasor_step <= '0;
      end else if (phasor_step != PHASOR_STEP_W'(PHASOR_STEPS)) begin
        phasor_step <= phasor_step + 1'b1;
      end
      phasor_valid <= {phasor_valid[PHASOR_DELAY-2:0], phasor_step != PHASOR_STEP_W'(PHASOR_STEPS)};
      phasor_slot <= {phasor_slot[PHASOR_DELAY-2:0], phasor_step};
    end
  end

  for (genvar lane = 0; lane < PHASOR_LANES; lane++) begin : g_phasor
    // The lane's angles are loaded beside the captured angles and shifted
    // out one a cycle, so the sine table reads a register, not a selection.
    // The oscillator lane takes the queue's next head, one cycle ahead.
    logic [PHASOR_STEPS-1:0][15:0] angle_queue;
    logic [PHASOR_STEPS-1:0][15:0] queue_next;
    logic [            15:0]       lane_angle;

    always_comb begin
      queue_next = angle_queue;
      for (int step = 0; step < PHASOR_STEPS; step++) begin
        if (acq_start) begin
          queue_next[step] = tone_table.active[lane*PHASOR_STEPS+step].angle;
        end else if (step < PHASOR_STEPS - 1) begin
          queue_next[step] = angle_queue[step+1];
        end
      end
    end

    always_ff @(posedge clk) begin
      angle_queue <= queue_next;
    end

    assign lane_angle = queue_next[0];

    /* verilator lint_off PINCONNECTEMPTY */
    lr_nco_lane u_phasor (
        .clk        (clk),
        .base       ({lane_angle, {(PHASE_W - 16) {1'b0}}}),
        .offset     ('0),
        .cosine     (lane_cos[lane]),
        .sine       (lane_sin[lane]),
        .cosine_next(),
        .sine_next  ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    always_ff @(posedge clk) begin
      for (int step = 0; step < PHASOR_STEPS; step++) begin
        if (phasor_valid[PHASOR_DELAY-1] && (phasor_slot[PHASOR_DELAY-1] == PHASOR_STEP_W'(step))) begin
          angle_cos[lane*PHASOR_STEPS+step] <= lane_cos[lane];
          angle_sin[lane*PHASOR_STEPS+step] <= lane_sin[lane];
        end
      end
    end
  end

  // DISCRIMINATOR
  logic                                        capture;
  logic        [ROTATE_DELAY-1:0]              rotate_valid;
  logic signed [   NUM_SLOTS-1:0][VALUE_W-1:0] rotated_re;
  logic signed [   NUM_SLOTS-1:0][VALUE_W-1:0] rotated_im;
  logic        [   NUM_SLOTS-1:0]              states;

  assign capture = (acq.result_valid != '0) && result_expected;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_rotate
    lr_readout_rotate u_rotate (
        .clk       (clk),
        .cosine    (angle_cos[slot]),
        .sine      (angle_sin[slot]),
        .load      (capture),
        .integral_i(acq.result_i[slot]),
        .integral_q(acq.result_q[slot]),
        .rotated_re(rotated_re[slot]),
        .rotated_im(rotated_im[slot])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      rotate_valid <= '0;
      result_valid <= 1'b0;
    end else begin
      rotate_valid <= {rotate_valid[ROTATE_DELAY-2:0], capture};
      result_valid <= rotate_valid[ROTATE_DELAY-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      states <= '0;
    end else if (rotate_valid[ROTATE_DELAY-1]) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        states[slot] <= acq_slots[slot] && ($signed(rotated_re[slot]) > $signed(threshold[slot]));
      end
    end
  end

  assign cmd.result_valid = result_valid;
  assign cmd.result_mask  = FB_MASK_W'(states);

  // FEEDBACK OUTPUT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fb_valid <= 1'b0;
      fb_mask  <= '0;
    end else begin
      fb_valid <= result_valid;
      if (result_valid) begin
        fb_mask <= FB_MASK_W'(states);
      end
    end
  end

  // SHOT RECORDS
  logic queue_idle;

  lr_readout_record #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_record (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (halt),
      .push       (result_valid && record_wanted),
      .tag        (job.desc.tag),
      .shot       (shot),
      .states     (FB_MASK_W'(states)),
      .slots      (acq_slots),
      .integrals  (job.desc.shot_integrals),
      .rotated_re (rotated_re),
      .rotated_im (rotated_im),
      .idle       (queue_idle),
      .dropped_now(shot_drop),
      .records    (records)
  );

  assign cmd.records_idle = queue_idle && !record_wanted;

endmodule
