// DMA engine with its trace packer and record multiplexers, with flat ports, for layout.
module lr_dma_wrap
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,
    output logic [AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [AXI_LEN_W-1:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    output logic [AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [AXI_LEN_W-1:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input logic engine_shot_drop,
    input logic windows_on,

    input logic sweep_job_start,
    input logic sweep_job_active,
    input desc_t sweep_job_desc,
    input cfg_t sweep_job_cfg,
    input logic sweep_job_abort,
    input logic sweep_job_halt,
    input logic sweep_job_done,
    input done_status_e sweep_job_status,

    input logic pulse_job_start,
    input logic pulse_job_active,
    input desc_t pulse_job_desc,
    input cfg_t pulse_job_cfg,
    input logic pulse_job_abort,
    input logic pulse_job_halt,
    input logic pulse_job_done,
    input done_status_e pulse_job_status,

    input logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0] csr_ring_base,
    input logic [NUM_RINGS-1:0][23:0] csr_ring_size,
    input logic [NUM_RINGS-1:0][23:0] csr_ring_tail,
    input logic [NUM_RINGS-1:0] csr_ring_init,
    output logic [NUM_RINGS-1:0][23:0] csr_ring_head,
    output logic [NUM_RINGS-1:0] csr_ring_idle,
    input logic [15:0] csr_bus_timeout,
    output logic [31:0] csr_shot_drops,
    output logic csr_bus_fault,

    input logic ref_plan_valid,
    output logic ref_plan_ready,
    input ref_plan_t ref_plan_data,

    output logic ref_entries_valid,
    input logic ref_entries_ready,
    output point_word_t ref_entries_data,

    output logic [1:0] err_events_axi_error,
    output axi_resp_e [1:0] err_events_axi_resp,
    output logic [1:0][AXI_ADDR_W-1:0] err_events_axi_addr,
    output logic err_events_bus_fault,
    output logic [1:0] err_events_fifo_overflow,

    input logic trace_points_valid,
    output logic trace_points_ready,
    input norm_point_t trace_points_data,

    input logic seg_records_valid,
    output logic seg_records_ready,
    input rec_beat_t seg_records_data,

    input logic dip_records_valid,
    output logic dip_records_ready,
    input rec_beat_t dip_records_data,

    input logic sweep_end_records_valid,
    output logic sweep_end_records_ready,
    input rec_beat_t sweep_end_records_data,

    input logic assign_records_valid,
    output logic assign_records_ready,
    input rec_beat_t assign_records_data,

    input logic track_records_valid,
    output logic track_records_ready,
    input rec_beat_t track_records_data,

    input logic shot_records_valid,
    output logic shot_records_ready,
    input rec_beat_t shot_records_data,

    input logic pulse_end_records_valid,
    output logic pulse_end_records_ready,
    input rec_beat_t pulse_end_records_data
);

  // INTERFACES
  lr_job_if sweep_job_if ();
  lr_job_if pulse_job_if ();
  lr_dma_csr_if csr_if ();
  lr_stream_if #(.T(ref_plan_t)) ref_plan_if ();
  lr_stream_if #(.T(point_word_t)) ref_entries_if ();
  lr_stream_if #(.T(rec_beat_t)) trace_records_if ();
  lr_stream_if #(.T(rec_beat_t)) report_records_if ();
  lr_stream_if #(.T(rec_beat_t)) readout_records_if ();
  lr_err_event_if err_events_if ();
  lr_stream_if #(.T(norm_point_t)) trace_points_if ();

  assign sweep_job_if.start = sweep_job_start;
  assign sweep_job_if.active = sweep_job_active;
  assign sweep_job_if.desc = sweep_job_desc;
  assign sweep_job_if.cfg = sweep_job_cfg;
  assign sweep_job_if.abort = sweep_job_abort;
  assign sweep_job_if.halt = sweep_job_halt;
  assign sweep_job_if.done = sweep_job_done;
  assign sweep_job_if.status = sweep_job_status;

  assign pulse_job_if.start = pulse_job_start;
  assign pulse_job_if.active = pulse_job_active;
  assign pulse_job_if.desc = pulse_job_desc;
  assign pulse_job_if.cfg = pulse_job_cfg;
  assign pulse_job_if.abort = pulse_job_abort;
  assign pulse_job_if.halt = pulse_job_halt;
  assign pulse_job_if.done = pulse_job_done;
  assign pulse_job_if.status = pulse_job_status;

  assign csr_if.ring_base = csr_ring_base;
  assign csr_if.ring_size = csr_ring_size;
  assign csr_if.ring_tail = csr_ring_tail;
  assign csr_if.ring_init = csr_ring_init;
  assign csr_ring_head = csr_if.ring_head;
  assign csr_ring_idle = csr_if.ring_idle;
  assign csr_if.bus_timeout = csr_bus_timeout;
  assign csr_shot_drops = csr_if.shot_drops;
  assign csr_bus_fault = csr_if.bus_fault;

  assign ref_plan_if.valid = ref_plan_valid;
  assign ref_plan_ready = ref_plan_if.ready;
  assign ref_plan_if.data = ref_plan_data;

  assign ref_entries_valid = ref_entries_if.valid;
  assign ref_entries_if.ready = ref_entries_ready;
  assign ref_entries_data = ref_entries_if.data;

  assign err_events_axi_error = err_events_if.axi_error;
  assign err_events_axi_resp = err_events_if.axi_resp;
  assign err_events_axi_addr = err_events_if.axi_addr;
  assign err_events_bus_fault = err_events_if.bus_fault;
  assign err_events_fifo_overflow = err_events_if.fifo_overflow;

  assign trace_points_if.valid = trace_points_valid;
  assign trace_points_ready = trace_points_if.ready;
  assign trace_points_if.data = trace_points_data;

  // DMA ENGINE
  lr_dma u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .sweep_job(sweep_job_if),
      .pulse_job(pulse_job_if),
      .csr(csr_if),
      .ref_plan(ref_plan_if),
      .ref_entries(ref_entries_if),
      .trace_records(trace_records_if),
      .report_records(report_records_if),
      .readout_records(readout_records_if),
      .engine_shot_drop(engine_shot_drop),
      .err_events(err_events_if)
  );

  // TRACE PACKER
  lr_trace_pack #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_trace_pack (
      .clk(clk),
      .rst_n(rst_n),
      .job(sweep_job_if),
      .points(trace_points_if),
      .windows_on(windows_on),
      .records(trace_records_if)
  );

  // RECORD MULTIPLEXERS
  localparam int unsigned REPORT_INPUTS = 5;
  localparam int unsigned READOUT_INPUTS = 2;

  rec_beat_t report_data [ REPORT_INPUTS];
  rec_beat_t readout_data[READOUT_INPUTS];

  assign report_data[0]  = seg_records_data;
  assign report_data[1]  = dip_records_data;
  assign report_data[2]  = sweep_end_records_data;
  assign report_data[3]  = assign_records_data;
  assign report_data[4]  = track_records_data;
  assign readout_data[0] = shot_records_data;
  assign readout_data[1] = pulse_end_records_data;

  lr_rec_mux #(
      .INPUTS(REPORT_INPUTS)
  ) u_report_mux (
      .clk(clk),
      .rst_n(rst_n),
      .flush(sweep_job_halt),
      .in_valid({
        track_records_valid,
        assign_records_valid,
        sweep_end_records_valid,
        dip_records_valid,
        seg_records_valid
      }),
      .in_ready({
        track_records_ready,
        assign_records_ready,
        sweep_end_records_ready,
        dip_records_ready,
        seg_records_ready
      }),
      .in_data(report_data),
      .out(report_records_if)
  );

  lr_rec_mux #(
      .INPUTS(READOUT_INPUTS)
  ) u_readout_mux (
      .clk(clk),
      .rst_n(rst_n),
      .flush(pulse_job_halt),
      .in_valid({pulse_end_records_valid, shot_records_valid}),
      .in_ready({pulse_end_records_ready, shot_records_ready}),
      .in_data(readout_data),
      .out(readout_records_if)
  );

endmodule
