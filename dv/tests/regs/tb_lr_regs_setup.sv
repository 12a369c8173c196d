// Register file feeding the sweep sequencer's descriptor check, for its unit test.
module tb_lr_regs_setup
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned LANES = 4
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pslverr,
    output logic                  sweep_start,
    output logic                  sweep_active,
    output logic [    FREQ_W-1:0] sweep_tolerance,
    output logic [          31:0] sweep_lo_freq,
    output logic [          31:0] sweep_fit_residual_limit,
    input  logic                  sweep_done,
    output logic                  setup_done,
    output logic                  setup_error
);

  lr_job_if sweep_job ();
  lr_job_if pulse_job ();
  lr_tone_table_if #(.NUM_SLOTS(NUM_SLOTS)) tone_table ();
  lr_pulse_state_if #(.NUM_SLOTS(NUM_SLOTS)) pulse_state ();
  lr_dma_csr_if dma_csr ();
  lr_err_event_if err_events ();

  logic        pready;
  logic        host_mem_wr;
  logic [ 1:0] host_mem_sel;
  logic [15:0] host_mem_addr;
  logic [31:0] host_mem_wdata;
  logic        irq;

  // QUIET NEIGHBOURS
  always_comb begin
    sweep_job.done           = sweep_done;
    sweep_job.status         = DONE_OK;
    sweep_job.halt           = 1'b0;
    pulse_job.done           = 1'b0;
    pulse_job.status         = DONE_OK;
    pulse_job.halt           = 1'b0;
    tone_table.commit        = 1'b0;
    tone_table.commit_slot   = '0;
    tone_table.commit_entry  = '0;
    pulse_state.busy         = '0;
    pulse_state.quiet        = 1'b1;
    dma_csr.ring_head        = '0;
    dma_csr.ring_idle        = '1;
    dma_csr.shot_drops       = '0;
    dma_csr.bus_fault        = 1'b0;
    err_events.axi_error     = '0;
    err_events.axi_resp      = '{default: AXI_OKAY};
    err_events.axi_addr      = '0;
    err_events.bus_fault     = 1'b0;
    err_events.fifo_overflow = '0;
    err_events.cand_overflow = 1'b0;
  end

  assign sweep_start              = sweep_job.start;
  assign sweep_active             = sweep_job.active;
  assign sweep_tolerance          = sweep_job.cfg.tolerance;
  assign sweep_lo_freq            = sweep_job.cfg.lo_freq;
  assign sweep_fit_residual_limit = sweep_job.cfg.fit_residual_limit;

  lr_regs #(
      .NUM_SLOTS(NUM_SLOTS),
      .LANES    (LANES)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (4'hF),
      .pprot         (3'b0),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .sweep_job     (sweep_job.dispatcher),
      .pulse_job     (pulse_job.dispatcher),
      .tone_table    (tone_table.table_side),
      .pulse_state   (pulse_state.sink),
      .dma_csr       (dma_csr.regs),
      .err_events    (err_events.monitor),
      .host_mem_wr   (host_mem_wr),
      .host_mem_sel  (host_mem_sel),
      .host_mem_addr (host_mem_addr),
      .host_mem_wdata(host_mem_wdata),
      .irq           (irq)
  );

  // DESCRIPTOR CHECK
  // Connected as in the sweep sequencer
  logic                               flush;
  logic [  NUM_SLOTS-1:0]             slots;
  logic [       SLOT_W:0]             slot_count;
  logic [  NUM_SLOTS-1:0][SLOT_W-1:0] pos_slot;
  logic [  NUM_SLOTS-1:0][FREQ_W-1:0] offset;
  logic                               track;
  logic [     FREQ_W-1:0]             half_span;
  logic [           15:0]             total_points;
  logic [   SETTLE_W-1:0]             settle_cycles;
  logic [           15:0]             dwell_cycles;
  logic [SEG_INDEX_W-1:0]             last_segment;
  logic [            4:0]             last_steps;

  assign flush = sweep_job.halt || !(sweep_job.active || sweep_job.start);

  lr_sweep_setup #(
      .NUM_SLOTS(NUM_SLOTS),
      .LANES    (LANES)
  ) u_setup (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .start        (sweep_job.start),
      .kind         (sweep_job.desc.kind),
      .comb         (sweep_job.desc.comb),
      .repeats_log2 (sweep_job.desc.repeats_log2),
      .slot_mask    (sweep_job.desc.slot_mask[NUM_SLOTS-1:0]),
      .points       (sweep_job.desc.points),
      .step         (sweep_job.desc.step),
      .settle       (sweep_job.desc.settle),
      .dwell        (sweep_job.desc.dwell),
      .design_list  (sweep_job.desc.use_design_list),
      .tolerance    (sweep_job.cfg.tolerance),
      .fit          (sweep_job.desc.fit),
      .done         (setup_done),
      .error        (setup_error),
      .slots        (slots),
      .slot_count   (slot_count),
      .pos_slot     (pos_slot),
      .offset       (offset),
      .track        (track),
      .half_span    (half_span),
      .total_points (total_points),
      .settle_cycles(settle_cycles),
      .dwell_cycles (dwell_cycles),
      .last_segment (last_segment),
      .last_steps   (last_steps)
  );

endmodule
