// Flat-port wrapper around the DMA engine for the unit testbench.
module tb_lr_dma
  import lr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // Job sides
    input logic sweep_halt,
    input logic pulse_halt,

    // Ring registers, ring r in bits 32r+31 to 32r or 24r+23 to 24r
    input  logic [NUM_RINGS*AXI_ADDR_W-1:0] ring_base,
    input  logic [        NUM_RINGS*24-1:0] ring_size,
    input  logic [        NUM_RINGS*24-1:0] ring_tail,
    input  logic [           NUM_RINGS-1:0] ring_init,
    output logic [        NUM_RINGS*24-1:0] ring_head,
    output logic [           NUM_RINGS-1:0] ring_idle,
    input  logic [                    15:0] bus_timeout,
    output logic [                    31:0] shot_drops,
    output logic                            bus_fault,

    // Reference plan and entries
    input  logic                  plan_valid,
    output logic                  plan_ready,
    input  logic [AXI_ADDR_W-1:0] plan_base,
    input  logic [      SLOT_W:0] plan_rec_slots,
    input  logic [  POINTS_W-1:0] plan_rec_points,
    input  logic [    SLOT_W-1:0] plan_first_pos,
    input  logic [    STEP_W-1:0] plan_first_step,
    input  logic [          15:0] plan_count,
    input  logic                  plan_window,
    output logic                  entry_valid,
    input  logic                  entry_ready,
    output logic [AXI_DATA_W-1:0] entry_data,

    // Record producers
    input  logic [           NUM_RINGS-1:0] rec_valid,
    output logic [           NUM_RINGS-1:0] rec_ready,
    input  logic [NUM_RINGS*AXI_DATA_W-1:0] rec_data,
    input  logic [           NUM_RINGS-1:0] rec_last,

    // Error events
    output logic [             1:0] axi_error,
    output logic [             3:0] axi_resp,
    output logic [2*AXI_ADDR_W-1:0] axi_addr,
    output logic                    event_bus_fault,
    output logic [             1:0] fifo_overflow
);

  lr_job_if sweep_job ();
  lr_job_if pulse_job ();
  lr_dma_csr_if csr ();
  lr_err_event_if err_events ();
  lr_stream_if #(.T(ref_plan_t)) ref_plan ();
  lr_stream_if #(.T(point_word_t)) ref_entries ();
  lr_stream_if #(.T(rec_beat_t)) trace_records ();
  lr_stream_if #(.T(rec_beat_t)) report_records ();
  lr_stream_if #(.T(rec_beat_t)) readout_records ();

  // JOB SIDES
  always_comb begin
    sweep_job.start  = 1'b0;
    sweep_job.active = 1'b0;
    sweep_job.desc   = '0;
    sweep_job.cfg    = '0;
    sweep_job.abort  = 1'b0;
    sweep_job.halt   = sweep_halt;
    sweep_job.done   = 1'b0;
    sweep_job.status = DONE_OK;
    pulse_job.start  = 1'b0;
    pulse_job.active = 1'b0;
    pulse_job.desc   = '0;
    pulse_job.cfg    = '0;
    pulse_job.abort  = 1'b0;
    pulse_job.halt   = pulse_halt;
    pulse_job.done   = 1'b0;
    pulse_job.status = DONE_OK;
  end

  // REGISTERS
  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring
    assign csr.ring_base[ring] = ring_base[ring*AXI_ADDR_W+:AXI_ADDR_W];
    assign csr.ring_size[ring] = ring_size[ring*24+:24];
    assign csr.ring_tail[ring] = ring_tail[ring*24+:24];
    assign ring_head[ring*24+:24] = csr.ring_head[ring];
  end
  assign csr.ring_init = ring_init;
  assign csr.bus_timeout = bus_timeout;
  assign ring_idle = csr.ring_idle;
  assign shot_drops = csr.shot_drops;
  assign bus_fault = csr.bus_fault;

  // STREAMS
  assign ref_plan.valid = plan_valid;
  assign ref_plan.data = '{
          base: plan_base,
          rec_slots: plan_rec_slots,
          rec_points: plan_rec_points,
          first_pos: plan_first_pos,
          first_step: plan_first_step,
          count: plan_count,
          window: plan_window
      };
  assign plan_ready = ref_plan.ready;
  assign entry_valid = ref_entries.valid;
  assign entry_data = ref_entries.data;
  assign ref_entries.ready = entry_ready;

  assign trace_records.valid = rec_valid[RING_TRACE];
  assign trace_records.data = '{
          data: rec_data[RING_TRACE*AXI_DATA_W+:AXI_DATA_W],
          last: rec_last[RING_TRACE]
      };
  assign report_records.valid = rec_valid[RING_REPORT];
  assign report_records.data = '{
          data: rec_data[RING_REPORT*AXI_DATA_W+:AXI_DATA_W],
          last: rec_last[RING_REPORT]
      };
  assign readout_records.valid = rec_valid[RING_READOUT];
  assign readout_records.data = '{
          data: rec_data[RING_READOUT*AXI_DATA_W+:AXI_DATA_W],
          last: rec_last[RING_READOUT]
      };
  assign rec_ready = {readout_records.ready, report_records.ready, trace_records.ready};

  // EVENTS
  assign axi_error = err_events.axi_error;
  assign axi_resp = {err_events.axi_resp[1], err_events.axi_resp[0]};
  assign axi_addr = {err_events.axi_addr[1], err_events.axi_addr[0]};
  assign event_bus_fault = err_events.bus_fault;
  assign fifo_overflow = err_events.fifo_overflow;

  lr_dma u_dma (
      .clk            (clk),
      .rst_n          (rst_n),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awlock   (m_axi_awlock),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arlock   (m_axi_arlock),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .sweep_job      (sweep_job.monitor),
      .pulse_job      (pulse_job.monitor),
      .csr            (csr.dma),
      .ref_plan       (ref_plan.sink),
      .ref_entries    (ref_entries.source),
      .trace_records  (trace_records.sink),
      .report_records (report_records.sink),
      .readout_records(readout_records.sink),
      .err_events     (err_events.dma)
  );

endmodule
