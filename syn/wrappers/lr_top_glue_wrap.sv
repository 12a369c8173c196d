// Synchronizers and search and track hand-off of the top level with flat ports, for layout.
module lr_top_glue_wrap
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16  // the hand-off has no slot count
) (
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


  // TOP GLUE
  lr_top_glue u_glue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lo_lock              (lo_lock),
      .trigger_in           (trigger_in),
      .lo_locked            (lo_locked),
      .trigger_seen         (trigger_seen),
      .sweep_kind           (sweep_kind),
      .track_window_valid   (track_window_valid),
      .track_window_ready   (track_window_ready),
      .track_window_data    (track_window_data),
      .research_window_valid(research_window_valid),
      .research_window_ready(research_window_ready),
      .research_window_data (research_window_data),
      .window_valid         (window_valid),
      .window_ready         (window_ready),
      .window_data          (window_data),
      .track_done           (track_done),
      .assign_done          (assign_done),
      .sweep_chain_done     (sweep_chain_done),
      .track_commit         (track_commit),
      .track_commit_slot    (track_commit_slot),
      .track_commit_entry   (track_commit_entry),
      .assign_commit        (assign_commit),
      .assign_commit_slot   (assign_commit_slot),
      .assign_commit_entry  (assign_commit_entry),
      .commit               (commit),
      .commit_slot          (commit_slot),
      .commit_entry         (commit_entry)
  );

endmodule
