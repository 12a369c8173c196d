// Input synchronizers and the search and track hand-off of the top level.
module lr_top_glue
  import lr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic lo_lock,
    input  logic trigger_in,
    output logic lo_locked,
    output logic trigger_seen,

    input job_type_e sweep_kind,

    input  logic    track_window_valid,
    output logic    track_window_ready,
    input  window_t track_window_data,
    input  logic    research_window_valid,
    output logic    research_window_ready,
    input  window_t research_window_data,
    output logic    window_valid,
    input  logic    window_ready,
    output window_t window_data,

    input  logic track_done,
    input  logic assign_done,
    output logic sweep_chain_done,

    input  logic              track_commit,
    input  logic [SLOT_W-1:0] track_commit_slot,
    input  tone_entry_t       track_commit_entry,
    input  logic              assign_commit,
    input  logic [SLOT_W-1:0] assign_commit_slot,
    input  tone_entry_t       assign_commit_entry,
    output logic              commit,
    output logic [SLOT_W-1:0] commit_slot,
    output tone_entry_t       commit_entry
);

  logic track_owns;

  // SYNCHRONIZERS
  lr_sync u_lo_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (lo_lock),
      .q    (lo_locked)
  );

  lr_sync u_trigger_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (trigger_in),
      .q    (trigger_seen)
  );

  // SEARCH AND TRACK HAND-OFF
  // Tracking owns the window requests, the end of the chain and the tone
  // table commits in track jobs, the bin assigner in search jobs. The commit
  // stays combinational, so a commit reaches the table in its own cycle.
  assign track_owns = (sweep_kind == JOB_TRACK);

  assign window_valid = track_owns ? track_window_valid : research_window_valid;
  assign window_data = track_owns ? track_window_data : research_window_data;
  assign track_window_ready = track_owns && window_ready;
  assign research_window_ready = !track_owns && window_ready;

  assign sweep_chain_done = track_owns ? track_done : assign_done;

  assign commit = track_owns ? track_commit : assign_commit;
  assign commit_slot = track_owns ? track_commit_slot : assign_commit_slot;
  assign commit_entry = track_owns ? track_commit_entry : assign_commit_entry;

endmodule
