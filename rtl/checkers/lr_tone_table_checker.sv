// Whole-entry copies between the staging, pending and active tone tables.
module lr_tone_table_checker
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        host_commit,
    input logic        [NUM_SLOTS-1:0] host_commit_mask,
    input logic                        sweep_commit,
    input logic        [   SLOT_W-1:0] sweep_commit_slot,
    input tone_entry_t                 sweep_commit_entry,
    input tone_entry_t [NUM_SLOTS-1:0] stage,
    input tone_entry_t [NUM_SLOTS-1:0] pending_entry,
    input tone_entry_t [NUM_SLOTS-1:0] active_entry,
    input logic        [NUM_SLOTS-1:0] pending_flag,
    input logic        [NUM_SLOTS-1:0] busy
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

  // Properties that compare two cycles also sample rst_n, so that no attempt
  // compares a cycle before a reset with one after it. The disable covers only
  // the cycles with rst_n low, and a reset may be a single cycle.

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : gen_slot
    host_copy_whole :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
        rst_n && host_commit && host_commit_mask[s] |=>
        pending_flag[s] && (pending_entry[s] == $past(
        stage[s]
    )))
    else $error("host commit did not copy the whole staging entry");

    sweep_copy_whole :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
        rst_n && sweep_commit && (32'(sweep_commit_slot) == s) && !(host_commit && host_commit_mask[s])
        |=> pending_flag[s] && (pending_entry[s] == $past(
        sweep_commit_entry
    )))
    else $error("sweep commit did not write the whole pending entry");

    // The host wins a commit to the same slot in the same cycle
    host_wins_same_cycle :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
        rst_n && host_commit && host_commit_mask[s] && sweep_commit && (32'(sweep_commit_slot) == s)
        |=> pending_flag[s] && (pending_entry[s] == $past(
        stage[s]
    )))
    else $error("sweep commit kept over a host commit to the same slot in the same cycle");

    same_cycle_seen :
    cover property (@(posedge clk) disable iff (!reset_seen || !rst_n)
        host_commit && host_commit_mask[s] && sweep_commit && (32'(sweep_commit_slot) == s));

    active_from_pending :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) $past(
        rst_n
    ) && $changed(
        active_entry[s]
    ) |-> $past(
        pending_flag[s] && !busy[s]
    ) && (active_entry[s] == $past(
        pending_entry[s]
    )))
    else $error("active entry changed other than by a whole pending copy");

    no_swap_while_busy :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rst_n && busy[s] |=> $stable(
        active_entry[s]
    ))
    else $error("active entry changed while the slot was busy");
  end

endmodule

bind lr_tone_table lr_tone_table_checker #(
    .NUM_SLOTS(NUM_SLOTS)
) u_lr_tone_table_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .host_commit       (host_commit),
    .host_commit_mask  (host_commit_mask),
    .sweep_commit      (tone_table.commit),
    .sweep_commit_slot (tone_table.commit_slot),
    .sweep_commit_entry(tone_table.commit_entry),
    .stage             (stage),
    .pending_entry     (pending_entry),
    .active_entry      (active_entry),
    .pending_flag      (pending_flag),
    .busy              (pulse_state.busy)
);
