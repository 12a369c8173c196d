// Fit results from the circle fitter to the tracker's FIT records.
interface lr_fit_if;
  import lr_pkg::*;

  logic              idle;         // no window being stored or fitted
  logic [SLOT_W-1:0] read_slot;
  fit_result_t       read_result;  // result of read_slot, one cycle after it

  modport fitter(output idle, input read_slot, output read_result);
  modport reader(input idle, output read_slot, input read_result);
  modport monitor(input idle, input read_slot, input read_result);
endinterface
