// Job hand-off from the dispatcher to the units of one side.
interface lr_job_if;
  import lr_pkg::*;

  logic         start;  // first cycle of a job
  logic         active;  // from start until done
  desc_t        desc;  // held while active
  cfg_t         cfg;  // configuration shadow, held while active
  // The name clashes only with a C++ library word in the simulator's model.
  /* verilator lint_off SYMRSVDWORD */
  logic         abort;  // host abort request
  /* verilator lint_on SYMRSVDWORD */
  logic         halt;  // units stop at a point boundary and flush
  logic         done;  // completion record is in the ring
  done_status_e status;

  modport dispatcher(
      output start,
      output active,
      output desc,
      output cfg,
      output abort,
      input done,
      input status
  );
  modport finisher(
      input start,
      input active,
      input desc,
      input cfg,
      input abort,
      output halt,
      output done,
      output status
  );
  modport unit(input start, input active, input desc, input cfg, input halt);
  modport monitor(
      input start,
      input active,
      input desc,
      input cfg,
      input abort,
      input halt,
      input done,
      input status
  );
endinterface
