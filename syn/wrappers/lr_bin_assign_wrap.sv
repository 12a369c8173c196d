// Bin assigner with flat ports, for layout.
module lr_bin_assign_wrap
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic chain_done,
    input logic host_mem_wr,
    input logic [1:0] host_mem_sel,
    input logic [15:0] host_mem_addr,
    input logic [31:0] host_mem_wdata,
    output logic assign_done,
    output logic cand_drop,
    output logic idle,

    input logic  job_start,
    input logic  job_active,
    input desc_t job_desc,
    input cfg_t  job_cfg,
    input logic  job_halt,

    input logic  cands_valid,
    input logic  cands_ready,
    input cand_t cands_data,

    output logic windows_valid,
    input logic windows_ready,
    output window_t windows_data,
    input logic windows_windows_on,

    input tone_entry_t [NUM_SLOTS-1:0] tone_table_active,
    input logic [NUM_SLOTS-1:0] tone_table_pending,
    output logic tone_table_commit,
    output logic [SLOT_W-1:0] tone_table_commit_slot,
    output tone_entry_t tone_table_commit_entry,

    output logic records_valid,
    input logic records_ready,
    output rec_beat_t records_data
);

  // INTERFACES
  lr_job_if job_if ();
  lr_stream_if #(.T(cand_t)) cands_if ();
  lr_window_if windows_if ();
  lr_tone_table_if #(.NUM_SLOTS(NUM_SLOTS)) tone_table_if ();
  lr_stream_if #(.T(rec_beat_t)) records_if ();

  assign job_if.start = job_start;
  assign job_if.active = job_active;
  assign job_if.desc = job_desc;
  assign job_if.cfg = job_cfg;
  assign job_if.halt = job_halt;

  assign cands_if.valid = cands_valid;
  assign cands_if.ready = cands_ready;
  assign cands_if.data = cands_data;

  assign windows_valid = windows_if.valid;
  assign windows_if.ready = windows_ready;
  assign windows_data = windows_if.data;
  assign windows_if.windows_on = windows_windows_on;

  assign tone_table_if.active = tone_table_active;
  assign tone_table_if.pending = tone_table_pending;
  assign tone_table_commit = tone_table_if.commit;
  assign tone_table_commit_slot = tone_table_if.commit_slot;
  assign tone_table_commit_entry = tone_table_if.commit_entry;

  assign records_valid = records_if.valid;
  assign records_if.ready = records_ready;
  assign records_data = records_if.data;

  // BIN ASSIGNER
  lr_bin_assign #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_bin_assign (
      .clk(clk),
      .rst_n(rst_n),
      .job(job_if),
      .cands(cands_if),
      .chain_done(chain_done),
      .host_mem_wr(host_mem_wr),
      .host_mem_sel(host_mem_sel),
      .host_mem_addr(host_mem_addr),
      .host_mem_wdata(host_mem_wdata),
      .windows(windows_if),
      .tone_table(tone_table_if),
      .records(records_if),
      .assign_done(assign_done),
      .cand_drop(cand_drop),
      .idle(idle)
  );

endmodule
