// Increment ownership of the tone generator NCOs.
module lr_tone_gen_owner_props
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [NUM_SLOTS-1:0]              sweep_on,
    input logic [NUM_SLOTS-1:0][ FREQ_W-1:0] sweep_freq,
    input logic [NUM_SLOTS-1:0]              pulse_on,
    input logic [NUM_SLOTS-1:0][ FREQ_W-1:0] pulse_freq,
    input logic [NUM_SLOTS-1:0][PHASE_W-1:0] inc
);

  // Checks start after the first reset, which may follow a clock edge.
  // The initial value is for simulation only.
  logic reset_seen;
  logic armed;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
    armed <= reset_seen && rst_n;
  end

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot

    // OWNER WORD
    a_pulse_word :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) armed && $past(
        pulse_on[slot]
    ) |-> inc[slot] == $past(
        pulse_freq[slot]
    ))
    else $error("slot %0d: pulse side owns the slot but its word is not used", slot);

    a_sweep_word :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) armed && !$past(
        pulse_on[slot]
    ) && $past(
        sweep_on[slot]
    ) |-> inc[slot] == $past(
        sweep_freq[slot]
    ))
    else $error("slot %0d: sweep side owns the slot but its word is not used", slot);

    a_word_held :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) armed && !$past(
        pulse_on[slot]
    ) && !$past(
        sweep_on[slot]
    ) |-> $stable(
        inc[slot]
    ))
    else $error("slot %0d: increment changed with no owner", slot);
  end

endmodule

bind lr_tone_gen lr_tone_gen_owner_props #(
    .NUM_SLOTS(NUM_SLOTS)
) u_lr_tone_gen_owner_props (
    .clk       (clk),
    .rst_n     (rst_n),
    .sweep_on  (sweep_tone.on),
    .sweep_freq(sweep_tone.freq),
    .pulse_on  (pulse_tone.on),
    .pulse_freq(pulse_tone.freq),
    .inc       (inc)
);
