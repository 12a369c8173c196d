// Play and acquisition commands from the feedback sequencer to the readout engine.
interface lr_pulse_cmd_if #(
    parameter int unsigned NUM_SLOTS = 16
);
  import lr_pkg::*;

  // PLAY
  logic                   play;  // issue, one cycle
  logic [  NUM_SLOTS-1:0] play_slots;
  logic [ ENV_ADDR_W-1:0] play_row;  // first envelope row
  logic [  ENV_LEN_W-1:0] play_length;  // rows, one per cycle

  // ACQUISITION
  logic                   acquire;  // issue, one cycle
  logic [  NUM_SLOTS-1:0] acq_slots;
  logic [ENV_ADDR_W-1:0]  acq_row;  // first weight row
  logic [ACQ_DELAY_W-1:0] acq_delay;  // cycles from issue to the window
  logic [  ENV_LEN_W-1:0] acq_length;  // window, cycles
  logic                   acq_record;  // write a shot record for this acquisition

  // STATUS
  logic                   play_active;
  logic                   acq_active;  // issued and not ended
  logic                   overlap;  // a play or acquisition was issued while one was active
  logic                   result_valid;  // one cycle per ended acquisition
  logic [  FB_MASK_W-1:0] result_mask;
  logic                   records_idle;  // no shot record held or in flight to the ring mux

  modport sequencer(
      output play,
      output play_slots,
      output play_row,
      output play_length,
      output acquire,
      output acq_slots,
      output acq_row,
      output acq_delay,
      output acq_length,
      output acq_record,
      input play_active,
      input acq_active,
      input overlap,
      input result_valid,
      input result_mask,
      input records_idle
  );
  modport engine(
      input play,
      input play_slots,
      input play_row,
      input play_length,
      input acquire,
      input acq_slots,
      input acq_row,
      input acq_delay,
      input acq_length,
      input acq_record,
      output play_active,
      output acq_active,
      output overlap,
      output result_valid,
      output result_mask,
      output records_idle
  );
endinterface
