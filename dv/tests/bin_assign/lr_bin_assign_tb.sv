// Flat-port wrapper of the bin assigner for the unit testbench.
module lr_bin_assign_tb
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     job_start,
    input  logic                                     job_active,
    input  logic                                     job_halt,
    input  logic [            $bits(desc_raw_t)-1:0] desc_raw,
    input  logic [                       FREQ_W-1:0] tolerance,
    input  logic [                       FREQ_W-1:0] min_spacing,
    input  logic [                             23:0] delay,
    input  logic                                     cands_valid,
    input  logic                                     cands_ready,
    input  logic [                $bits(cand_t)-1:0] cands_data,
    input  logic                                     chain_done,
    input  logic                                     host_mem_wr,
    input  logic [                              1:0] host_mem_sel,
    input  logic [                             15:0] host_mem_addr,
    input  logic [                             31:0] host_mem_wdata,
    output logic                                     window_valid,
    input  logic                                     window_ready,
    output logic [              $bits(window_t)-1:0] window_data,
    input  logic                                     windows_on,
    input  logic [NUM_SLOTS*$bits(tone_entry_t)-1:0] tone_active,
    output logic                                     commit,
    output logic [                       SLOT_W-1:0] commit_slot,
    output logic [          $bits(tone_entry_t)-1:0] commit_entry,
    output logic                                     records_valid,
    input  logic                                     records_ready,
    output logic [            $bits(rec_beat_t)-1:0] records_data,
    output logic                                     assign_done,
    output logic                                     cand_drop,
    output logic                                     idle
);

  lr_job_if job ();
  lr_stream_if #(.T(cand_t)) cands ();
  lr_stream_if #(.T(rec_beat_t)) records ();
  lr_window_if windows ();
  lr_tone_table_if #(.NUM_SLOTS(NUM_SLOTS)) tone_table ();

  // JOB
  always_comb begin
    job.start           = job_start;
    job.active          = job_active;
    job.halt            = job_halt;
    job.abort           = 1'b0;
    job.done            = 1'b0;
    job.status          = DONE_OK;
    job.desc            = desc_unpack(desc_raw);
    job.cfg             = '0;
    job.cfg.tolerance   = tolerance;
    job.cfg.min_spacing = min_spacing;
    job.cfg.delay       = delay;
  end

  // STREAMS AND PORTS
  assign cands.valid        = cands_valid;
  assign cands.ready        = cands_ready;
  assign cands.data         = cands_data;
  assign records_valid      = records.valid;
  assign records.ready      = records_ready;
  assign records_data       = records.data;
  assign window_valid       = windows.valid;
  assign windows.ready      = window_ready;
  assign window_data        = windows.data;
  assign windows.windows_on = windows_on;
  assign tone_table.active  = tone_active;
  assign tone_table.pending = '0;
  assign commit             = tone_table.commit;
  assign commit_slot        = tone_table.commit_slot;
  assign commit_entry       = tone_table.commit_entry;

  lr_bin_assign #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job           (job.unit),
      .cands         (cands.monitor),
      .chain_done    (chain_done),
      .host_mem_wr   (host_mem_wr),
      .host_mem_sel  (host_mem_sel),
      .host_mem_addr (host_mem_addr),
      .host_mem_wdata(host_mem_wdata),
      .windows       (windows.requester),
      .tone_table    (tone_table.writer),
      .records       (records.source),
      .assign_done   (assign_done),
      .cand_drop     (cand_drop),
      .idle          (idle)
  );

endmodule
