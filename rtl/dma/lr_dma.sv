// AXI4 manager for reference reads and the three record rings.
module lr_dma
  import lr_pkg::*;
#(
    parameter int unsigned RING_BUFFER     = 32,
    parameter int unsigned WRITES_PER_RING = 4,
    parameter int unsigned PREFETCH        = 32,
    parameter int unsigned READS           = 8
) (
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

          lr_job_if.monitor   sweep_job,
          lr_job_if.monitor   pulse_job,
          lr_dma_csr_if.dma   csr,
          lr_stream_if.sink   ref_plan,
          lr_stream_if.source ref_entries,
          lr_stream_if.sink   trace_records,
          lr_stream_if.sink   report_records,
          lr_stream_if.sink   readout_records,
    // Tied low where no readout engine is attached, as in the DMA's own testbench
    input logic               engine_shot_drop = 1'b0,  // dropped in the readout engine's queue
          lr_err_event_if.dma err_events
);

  localparam int unsigned LEN_W = $clog2(AXI_MAX_BURST + 1);

  logic bus_fault;
  logic issue_enable;

  assign issue_enable = !bus_fault;

  // RING INPUTS
  logic      [NUM_RINGS-1:0] in_valid;
  logic      [NUM_RINGS-1:0] in_ready;
  rec_beat_t [NUM_RINGS-1:0] in_data;
  logic      [NUM_RINGS-1:0] ring_halt;

  assign in_valid[RING_TRACE]    = trace_records.valid;
  assign in_data[RING_TRACE]     = trace_records.data;
  assign trace_records.ready     = in_ready[RING_TRACE];
  assign in_valid[RING_REPORT]   = report_records.valid;
  assign in_data[RING_REPORT]    = report_records.data;
  assign report_records.ready    = in_ready[RING_REPORT];
  assign in_valid[RING_READOUT]  = readout_records.valid;
  assign in_data[RING_READOUT]   = readout_records.data;
  assign readout_records.ready   = in_ready[RING_READOUT];

  assign ring_halt[RING_TRACE]   = sweep_job.halt;
  assign ring_halt[RING_REPORT]  = sweep_job.halt;
  assign ring_halt[RING_READOUT] = pulse_job.halt;

  // RINGS
  logic      [NUM_RINGS-1:0]                 req_valid;
  logic      [NUM_RINGS-1:0]                 req_grant;
  logic      [NUM_RINGS-1:0][AXI_ADDR_W-1:0] req_addr;
  logic      [NUM_RINGS-1:0][     LEN_W-1:0] req_len;
  logic      [NUM_RINGS-1:0]                 req_pad;
  logic      [NUM_RINGS-1:0][           7:0] req_pad_len;
  logic      [NUM_RINGS-1:0]                 req_header;
  logic      [NUM_RINGS-1:0][          15:0] req_seq;
  logic      [NUM_RINGS-1:0][AXI_DATA_W-1:0] beat_data;
  logic      [NUM_RINGS-1:0]                 beat_pop;
  logic      [NUM_RINGS-1:0]                 resp_valid;
  axi_resp_e                                 resp;
  logic      [NUM_RINGS-1:0]                 ring_error;
  axi_resp_e [NUM_RINGS-1:0]                 ring_error_resp;
  logic      [NUM_RINGS-1:0][AXI_ADDR_W-1:0] ring_error_addr;
  logic      [NUM_RINGS-1:0]                 ring_timeout;
  // Only the readout ring drops records
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [NUM_RINGS-1:0]                 shot_drop;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring
    lr_dma_ring #(
        .BUF_DEPTH  (RING_BUFFER),
        .OUTSTANDING(WRITES_PER_RING),
        .DROP_SHOTS (ring == RING_READOUT)
    ) u_ring (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (in_valid[ring]),
        .in_ready    (in_ready[ring]),
        .in_data     (in_data[ring]),
        .base        (csr.ring_base[ring]),
        .size        (csr.ring_size[ring]),
        .tail        (csr.ring_tail[ring]),
        .init        (csr.ring_init[ring]),
        .head        (csr.ring_head[ring]),
        .idle        (csr.ring_idle[ring]),
        .halt        (ring_halt[ring]),
        .issue_enable(issue_enable),
        .bus_timeout (csr.bus_timeout),
        .req_valid   (req_valid[ring]),
        .req_grant   (req_grant[ring]),
        .req_addr    (req_addr[ring]),
        .req_len     (req_len[ring]),
        .req_pad     (req_pad[ring]),
        .req_pad_len (req_pad_len[ring]),
        .req_header  (req_header[ring]),
        .req_seq     (req_seq[ring]),
        .beat_data   (beat_data[ring]),
        .beat_pop    (beat_pop[ring]),
        .resp_valid  (resp_valid[ring]),
        .resp        (resp),
        .error       (ring_error[ring]),
        .error_resp  (ring_error_resp[ring]),
        .error_addr  (ring_error_addr[ring]),
        .timeout     (ring_timeout[ring]),
        .shot_drop   (shot_drop[ring])
    );
  end

  lr_dma_write u_write (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_enable (issue_enable),
      .req_valid    (req_valid),
      .req_grant    (req_grant),
      .req_addr     (req_addr),
      .req_len      (req_len),
      .req_pad      (req_pad),
      .req_pad_len  (req_pad_len),
      .req_header   (req_header),
      .req_seq      (req_seq),
      .beat_data    (beat_data),
      .beat_pop     (beat_pop),
      .resp_valid   (resp_valid),
      .resp         (resp),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready)
  );

  // REFERENCE READS
  logic                       read_error;
  axi_resp_e                  read_error_resp;
  logic      [AXI_ADDR_W-1:0] read_error_addr;
  logic                       read_timeout;

  lr_dma_read #(
      .PREFETCH   (PREFETCH),
      .OUTSTANDING(READS)
  ) u_read (
      .clk          (clk),
      .rst_n        (rst_n),
      .halt         (sweep_job.halt),
      .issue_enable (issue_enable),
      .bus_timeout  (csr.bus_timeout),
      .plan_valid   (ref_plan.valid),
      .plan_ready   (ref_plan.ready),
      .plan         (ref_plan.data),
      .entry_valid  (ref_entries.valid),
      .entry_ready  (ref_entries.ready),
      .entry        (ref_entries.data),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .error        (read_error),
      .error_resp   (read_error_resp),
      .error_addr   (read_error_addr),
      .timeout      (read_timeout)
  );

  // ERROR EVENTS
  // One pulse per failed response. Reads come first when several sweep-side
  // responses fail in the same cycle, so the reported address is one of them.
  logic      [1:0]                 side_error;
  axi_resp_e [1:0]                 side_resp;
  logic      [1:0][AXI_ADDR_W-1:0] side_addr;

  always_comb begin
    side_error[SIDE_SWEEP] = read_error || ring_error[RING_TRACE] || ring_error[RING_REPORT];
    side_error[SIDE_PULSE] = ring_error[RING_READOUT];
    if (read_error) begin
      side_resp[SIDE_SWEEP] = read_error_resp;
      side_addr[SIDE_SWEEP] = read_error_addr;
    end else if (ring_error[RING_TRACE]) begin
      side_resp[SIDE_SWEEP] = ring_error_resp[RING_TRACE];
      side_addr[SIDE_SWEEP] = ring_error_addr[RING_TRACE];
    end else begin
      side_resp[SIDE_SWEEP] = ring_error_resp[RING_REPORT];
      side_addr[SIDE_SWEEP] = ring_error_addr[RING_REPORT];
    end
    side_resp[SIDE_PULSE] = ring_error_resp[RING_READOUT];
    side_addr[SIDE_PULSE] = ring_error_addr[RING_READOUT];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_events.axi_error <= '0;
      err_events.axi_resp  <= {AXI_OKAY, AXI_OKAY};
      err_events.axi_addr  <= '0;
    end else begin
      err_events.axi_error <= side_error;
      for (int side = 0; side < 2; side++) begin
        if (side_error[side]) begin
          err_events.axi_resp[side] <= side_resp[side];
          err_events.axi_addr[side] <= side_addr[side];
        end
      end
    end
  end

  assign err_events.fifo_overflow = '0;

  // BUS FAULT
  // AXI cannot cancel a transaction, so a fault holds until reset.
  logic fault_now;

  assign fault_now = (|ring_timeout) || read_timeout;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_fault            <= 1'b0;
      err_events.bus_fault <= 1'b0;
    end else begin
      bus_fault            <= bus_fault || fault_now;
      err_events.bus_fault <= fault_now && !bus_fault;
    end
  end

  assign csr.bus_fault = bus_fault;

  // SHOT DROPS
  // The engine and the ring can each drop a record in the same cycle.
  logic [ 1:0] drops_now;
  logic [32:0] drops_sum;

  assign drops_now = 2'(shot_drop[RING_READOUT]) + 2'(engine_shot_drop);
  assign drops_sum = {1'b0, csr.shot_drops} + 33'(drops_now);

  always_ff @(posedge clk) begin
    if (!rst_n || csr.ring_init[RING_READOUT]) begin
      csr.shot_drops <= '0;
    end else if (drops_now != '0) begin
      csr.shot_drops <= drops_sum[32] ? '1 : drops_sum[31:0];
    end
  end

endmodule
