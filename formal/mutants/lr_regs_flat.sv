// Register file with every interface member on a flat port, for equivalence runs.
module lr_regs_flat
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned LANES     = 4
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          psel,
    input  logic                                          penable,
    input  logic                                          pwrite,
    input  logic         [APB_ADDR_W-1:0]                 paddr,
    input  logic         [APB_DATA_W-1:0]                 pwdata,
    input  logic         [           3:0]                 pstrb,
    input  logic         [           2:0]                 pprot,
    output logic                                          pready,
    output logic         [APB_DATA_W-1:0]                 prdata,
    output logic                                          pslverr,
    output logic                                          sweep_start,
    output logic                                          sweep_active,
    output desc_t                                         sweep_desc,
    output cfg_t                                          sweep_cfg,
    output logic                                          sweep_abort,
    input  logic                                          sweep_done,
    input  done_status_e                                  sweep_status,
    output logic                                          pulse_start,
    output logic                                          pulse_active,
    output desc_t                                         pulse_desc,
    output cfg_t                                          pulse_cfg,
    output logic                                          pulse_abort,
    input  logic                                          pulse_done,
    input  done_status_e                                  pulse_status,
    output tone_entry_t  [ NUM_SLOTS-1:0]                 tone_active,
    output logic         [ NUM_SLOTS-1:0]                 tone_pending,
    input  logic                                          tone_commit,
    input  logic         [    SLOT_W-1:0]                 tone_commit_slot,
    input  tone_entry_t                                   tone_commit_entry,
    input  logic         [ NUM_SLOTS-1:0]                 pulse_busy,
    input  logic                                          pulse_quiet,
    output logic         [ NUM_RINGS-1:0][AXI_ADDR_W-1:0] ring_base,
    output logic         [ NUM_RINGS-1:0][          23:0] ring_size,
    output logic         [ NUM_RINGS-1:0][          23:0] ring_tail,
    output logic         [ NUM_RINGS-1:0]                 ring_init,
    output logic         [          15:0]                 bus_timeout,
    input  logic         [ NUM_RINGS-1:0][          23:0] ring_head,
    input  logic         [ NUM_RINGS-1:0]                 ring_idle,
    input  logic         [          31:0]                 shot_drops,
    input  logic                                          dma_bus_fault,
    input  logic         [           1:0]                 axi_error,
    input  axi_resp_e    [           1:0]                 axi_resp,
    input  logic         [           1:0][AXI_ADDR_W-1:0] axi_addr,
    input  logic                                          err_bus_fault,
    input  logic         [           1:0]                 fifo_overflow,
    input  logic                                          cand_overflow,
    output logic                                          host_mem_wr,
    output logic         [           1:0]                 host_mem_sel,
    output logic         [          15:0]                 host_mem_addr,
    output logic         [          31:0]                 host_mem_wdata,
    output logic                                          irq
);

  lr_job_if sweep_job ();
  lr_job_if pulse_job ();
  lr_tone_table_if #(.NUM_SLOTS(NUM_SLOTS)) tone_table ();
  lr_pulse_state_if #(.NUM_SLOTS(NUM_SLOTS)) pulse_state ();
  lr_dma_csr_if dma_csr ();
  lr_err_event_if err_events ();

  // JOBS
  assign sweep_start              = sweep_job.start;
  assign sweep_active             = sweep_job.active;
  assign sweep_desc               = sweep_job.desc;
  assign sweep_cfg                = sweep_job.cfg;
  assign sweep_abort              = sweep_job.abort;
  assign sweep_job.done           = sweep_done;
  assign sweep_job.status         = sweep_status;
  assign sweep_job.halt           = 1'b0;
  assign pulse_start              = pulse_job.start;
  assign pulse_active             = pulse_job.active;
  assign pulse_desc               = pulse_job.desc;
  assign pulse_cfg                = pulse_job.cfg;
  assign pulse_abort              = pulse_job.abort;
  assign pulse_job.done           = pulse_done;
  assign pulse_job.status         = pulse_status;
  assign pulse_job.halt           = 1'b0;

  // TONE TABLE AND PULSE STATE
  assign tone_active              = tone_table.active;
  assign tone_pending             = tone_table.pending;
  assign tone_table.commit        = tone_commit;
  assign tone_table.commit_slot   = tone_commit_slot;
  assign tone_table.commit_entry  = tone_commit_entry;
  assign pulse_state.busy         = pulse_busy;
  assign pulse_state.quiet        = pulse_quiet;

  // DMA REGISTERS
  assign ring_base                = dma_csr.ring_base;
  assign ring_size                = dma_csr.ring_size;
  assign ring_tail                = dma_csr.ring_tail;
  assign ring_init                = dma_csr.ring_init;
  assign bus_timeout              = dma_csr.bus_timeout;
  assign dma_csr.ring_head        = ring_head;
  assign dma_csr.ring_idle        = ring_idle;
  assign dma_csr.shot_drops       = shot_drops;
  assign dma_csr.bus_fault        = dma_bus_fault;

  // ERROR EVENTS
  assign err_events.axi_error     = axi_error;
  assign err_events.axi_resp      = axi_resp;
  assign err_events.axi_addr      = axi_addr;
  assign err_events.bus_fault     = err_bus_fault;
  assign err_events.fifo_overflow = fifo_overflow;
  assign err_events.cand_overflow = cand_overflow;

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
      .pstrb         (pstrb),
      .pprot         (pprot),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .sweep_job     (sweep_job),
      .pulse_job     (pulse_job),
      .tone_table    (tone_table),
      .pulse_state   (pulse_state),
      .dma_csr       (dma_csr),
      .err_events    (err_events),
      .host_mem_wr   (host_mem_wr),
      .host_mem_sel  (host_mem_sel),
      .host_mem_addr (host_mem_addr),
      .host_mem_wdata(host_mem_wdata),
      .irq           (irq)
  );

endmodule
