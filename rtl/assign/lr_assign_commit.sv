// Builds whole tone table entries for assigned slots, with the angle corrected for the retune.
module lr_assign_commit
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                feed,
    input  logic                   [SLOT_W-1:0] feed_slot,
    input  logic                   [FREQ_W-1:0] feed_freq,
    input  logic                   [      23:0] delay,
           lr_tone_table_if.writer              tone_table,
    output logic                                busy
);

  localparam int unsigned DELAY_W = 24;
  localparam int unsigned ROUND_W = 40;  // angle bits 39:24 and the carry into them
  localparam int unsigned ANGLE_LSB = 24;
  localparam int unsigned STAGES = 5;

  logic        [ STAGES-1:0] valid;
  logic        [ SLOT_W-1:0] slot                                  [STAGES];
  logic        [ FREQ_W-1:0] new_freq                              [STAGES];
  tone_entry_t               old_entry                             [STAGES];
  logic        [DELAY_W-1:0] delay_held;
  logic signed [ FREQ_W-1:0] delta;
  logic signed [ROUND_W-1:0] product;  // modulo 2^40 is enough
  logic        [       15:0] rotation;
  tone_entry_t               active_entry;

  // The slot index of the feed is always below NUM_SLOTS.
  assign active_entry = tone_table.active[feed_slot[$clog2(NUM_SLOTS)-1:0]];

  // VALID CHAIN
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:0], feed};
    end
  end

  // CARRIED FIELDS
  always_ff @(posedge clk) begin
    slot[0]      <= feed_slot;
    new_freq[0]  <= feed_freq;
    old_entry[0] <= active_entry;
    for (int stage = 1; stage < STAGES; stage++) begin
      slot[stage]      <= slot[stage-1];
      new_freq[stage]  <= new_freq[stage-1];
      old_entry[stage] <= old_entry[stage-1];
    end
  end

  // ANGLE CORRECTION
  // The delay is taken only with a feed. A copy loaded every cycle would be
  // merged by synthesis with the normalizer's own copy of the same field and
  // drive both multipliers.
  always_ff @(posedge clk) begin
    if (feed) begin
      delay_held <= delay;
    end
  end

  // The multiplier's operand registers hold the frequency change in stage 1,
  // its partial products stage 2 and its product stage 3.
  assign delta = $signed(new_freq[0] - old_entry[0].freq);

  lr_mul #(
      .A_W     (FREQ_W),
      .B_W     (DELAY_W),
      .B_SIGNED(1'b0),
      .P_W     (ROUND_W)
  ) u_mul (
      .clk (clk),
      .load(1'b1),
      .a   (delta),
      .b   (delay_held),
      .p   (product)
  );

  always_ff @(posedge clk) begin
    rotation <= 16'((product + ROUND_W'(1 << (ANGLE_LSB - 1))) >> ANGLE_LSB);
  end

  // COMMIT PORT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tone_table.commit <= 1'b0;
    end else begin
      tone_table.commit <= valid[STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    tone_table.commit_slot            <= slot[STAGES-1];
    tone_table.commit_entry.freq      <= new_freq[STAGES-1];
    tone_table.commit_entry.amp       <= old_entry[STAGES-1].amp;
    tone_table.commit_entry.threshold <= old_entry[STAGES-1].threshold;
    tone_table.commit_entry.angle     <= old_entry[STAGES-1].angle - rotation;
  end

  assign busy = |valid || tone_table.commit;

endmodule
