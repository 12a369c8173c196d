// Re-search windows from the bin assigner to the sweep sequencer.
interface lr_window_if;
  import lr_pkg::*;

  logic    valid;
  logic    ready;
  window_t data;
  logic    windows_on;  // points now come from re-search windows, until the job ends

  modport requester(output valid, output data, input ready, input windows_on);
  modport sequencer(input valid, input data, output ready, output windows_on);
  modport monitor(input valid, input data, input ready, input windows_on);
endinterface
