// Register file, job queue and tone table with flat ports, for layout.
module lr_regs_wrap
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned LANES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pslverr,
    output logic host_mem_wr,
    output logic [1:0] host_mem_sel,
    output logic [15:0] host_mem_addr,
    output logic [31:0] host_mem_wdata,
    output logic irq,

    output logic sweep_job_start,
    output logic sweep_job_active,
    output desc_t sweep_job_desc,
    output cfg_t sweep_job_cfg,
    output logic sweep_job_abort,
    input logic sweep_job_done,
    input done_status_e sweep_job_status,

    output logic pulse_job_start,
    output logic pulse_job_active,
    output desc_t pulse_job_desc,
    output cfg_t pulse_job_cfg,
    output logic pulse_job_abort,
    input logic pulse_job_done,
    input done_status_e pulse_job_status,

    output tone_entry_t [NUM_SLOTS-1:0] tone_table_active,
    output logic [NUM_SLOTS-1:0] tone_table_pending,
    input logic tone_table_commit,
    input logic [SLOT_W-1:0] tone_table_commit_slot,
    input tone_entry_t tone_table_commit_entry,

    input logic [NUM_SLOTS-1:0] pulse_state_busy,
    input logic pulse_state_quiet,

    output logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0] dma_csr_ring_base,
    output logic [NUM_RINGS-1:0][23:0] dma_csr_ring_size,
    output logic [NUM_RINGS-1:0][23:0] dma_csr_ring_tail,
    output logic [NUM_RINGS-1:0] dma_csr_ring_init,
    input logic [NUM_RINGS-1:0][23:0] dma_csr_ring_head,
    input logic [NUM_RINGS-1:0] dma_csr_ring_idle,
    output logic [15:0] dma_csr_bus_timeout,
    input logic [31:0] dma_csr_shot_drops,
    input logic dma_csr_bus_fault,

    input logic [1:0] err_events_axi_error,
    input axi_resp_e [1:0] err_events_axi_resp,
    input logic [1:0][AXI_ADDR_W-1:0] err_events_axi_addr,
    input logic err_events_bus_fault,
    input logic [1:0] err_events_fifo_overflow,
    input logic err_events_cand_overflow
);

  // INTERFACES
  lr_job_if sweep_job_if ();
  lr_job_if pulse_job_if ();
  lr_tone_table_if #(.NUM_SLOTS(NUM_SLOTS)) tone_table_if ();
  lr_pulse_state_if #(.NUM_SLOTS(NUM_SLOTS)) pulse_state_if ();
  lr_dma_csr_if dma_csr_if ();
  lr_err_event_if err_events_if ();

  assign sweep_job_start = sweep_job_if.start;
  assign sweep_job_active = sweep_job_if.active;
  assign sweep_job_desc = sweep_job_if.desc;
  assign sweep_job_cfg = sweep_job_if.cfg;
  assign sweep_job_abort = sweep_job_if.abort;
  assign sweep_job_if.done = sweep_job_done;
  assign sweep_job_if.status = sweep_job_status;

  assign pulse_job_start = pulse_job_if.start;
  assign pulse_job_active = pulse_job_if.active;
  assign pulse_job_desc = pulse_job_if.desc;
  assign pulse_job_cfg = pulse_job_if.cfg;
  assign pulse_job_abort = pulse_job_if.abort;
  assign pulse_job_if.done = pulse_job_done;
  assign pulse_job_if.status = pulse_job_status;

  assign tone_table_active = tone_table_if.active;
  assign tone_table_pending = tone_table_if.pending;
  assign tone_table_if.commit = tone_table_commit;
  assign tone_table_if.commit_slot = tone_table_commit_slot;
  assign tone_table_if.commit_entry = tone_table_commit_entry;

  assign pulse_state_if.busy = pulse_state_busy;
  assign pulse_state_if.quiet = pulse_state_quiet;

  assign dma_csr_ring_base = dma_csr_if.ring_base;
  assign dma_csr_ring_size = dma_csr_if.ring_size;
  assign dma_csr_ring_tail = dma_csr_if.ring_tail;
  assign dma_csr_ring_init = dma_csr_if.ring_init;
  assign dma_csr_if.ring_head = dma_csr_ring_head;
  assign dma_csr_if.ring_idle = dma_csr_ring_idle;
  assign dma_csr_bus_timeout = dma_csr_if.bus_timeout;
  assign dma_csr_if.shot_drops = dma_csr_shot_drops;
  assign dma_csr_if.bus_fault = dma_csr_bus_fault;

  assign err_events_if.axi_error = err_events_axi_error;
  assign err_events_if.axi_resp = err_events_axi_resp;
  assign err_events_if.axi_addr = err_events_axi_addr;
  assign err_events_if.bus_fault = err_events_bus_fault;
  assign err_events_if.fifo_overflow = err_events_fifo_overflow;
  assign err_events_if.cand_overflow = err_events_cand_overflow;

  // REGISTERS
  lr_regs #(
      .NUM_SLOTS(NUM_SLOTS),
      .LANES(LANES)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .sweep_job(sweep_job_if),
      .pulse_job(pulse_job_if),
      .tone_table(tone_table_if),
      .pulse_state(pulse_state_if),
      .dma_csr(dma_csr_if),
      .err_events(err_events_if),
      .host_mem_wr(host_mem_wr),
      .host_mem_sel(host_mem_sel),
      .host_mem_addr(host_mem_addr),
      .host_mem_wdata(host_mem_wdata),
      .irq(irq)
  );

endmodule
