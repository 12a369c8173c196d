// Active tone table and whole-entry commits from the sweep side.
interface lr_tone_table_if #(
    parameter int unsigned NUM_SLOTS = 16
);
  import lr_pkg::*;

  tone_entry_t [NUM_SLOTS-1:0] active;
  logic        [NUM_SLOTS-1:0] pending;  // committed, waiting for the pulse boundary
  logic                        commit;  // write entry to the pending copy and commit it
  logic        [   SLOT_W-1:0] commit_slot;
  tone_entry_t                 commit_entry;

  modport table_side(
      output active,
      output pending,
      input commit,
      input commit_slot,
      input commit_entry
  );
  modport writer(
      input active,
      input pending,
      output commit,
      output commit_slot,
      output commit_entry
  );
  modport reader(input active, input pending);
endinterface
