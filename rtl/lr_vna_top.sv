// Top level of the multiplexed readout subsystem with flat ports.
module lr_vna_top
  import lr_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0,
    localparam int unsigned NUM_SLOTS = build_slots(SMALL_BUILD),
    localparam int unsigned LANES = build_lanes(SMALL_BUILD)
) (
    input logic clk,
    input logic rst_n,

    // APB4 target
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic                  pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pslverr,

    // AXI4 manager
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

    // DAC samples, lane k in bits 16k+15 to 16k
    output logic [LANES*SAMPLE_W-1:0] dac_i,
    output logic [LANES*SAMPLE_W-1:0] dac_q,
    output logic                      dac_valid,

    // ADC samples
    input logic [LANES*SAMPLE_W-1:0] adc_i,
    input logic [LANES*SAMPLE_W-1:0] adc_q,
    input logic [         LANES-1:0] adc_over,
    input logic                      adc_valid,

    // Control
    input  logic                 lo_lock,
    input  logic                 trigger_in,
    output logic                 trigger_out,
    output logic [FB_MASK_W-1:0] fb_mask,
    output logic                 fb_valid,
    output logic                 irq
);

  // SYNCHRONIZED INPUTS
  // The synchronizers sit in u_glue with the search and track hand-off.
  logic lo_locked;
  logic trigger_seen;

  // INTERFACES
  lr_job_if sweep_job ();
  lr_job_if pulse_job ();
  lr_tone_src_if #(.NUM_SLOTS(NUM_SLOTS)) sweep_tone ();
  lr_tone_src_if #(.NUM_SLOTS(NUM_SLOTS)) pulse_tone ();
  lr_pulse_state_if #(.NUM_SLOTS(NUM_SLOTS)) pulse_state ();
  lr_phasor_if #(
      .NUM_SLOTS(NUM_SLOTS),
      .LANES    (LANES)
  ) phasor ();
  lr_demod_ctrl_if #(.NUM_SLOTS(NUM_SLOTS)) demod_ctrl ();
  lr_acq_if #(.NUM_SLOTS(NUM_SLOTS)) acq ();
  lr_pulse_cmd_if #(.NUM_SLOTS(NUM_SLOTS)) pulse_cmd ();
  lr_verdict_if seg_verdict ();
  lr_tone_table_if #(.NUM_SLOTS(NUM_SLOTS)) tone_table ();
  lr_dma_csr_if dma_csr ();
  lr_err_event_if err_events ();
  lr_window_if windows ();
  lr_window_if track_windows ();
  lr_window_if research_windows ();
  lr_tone_table_if #(.NUM_SLOTS(NUM_SLOTS)) assign_table ();
  lr_tone_table_if #(.NUM_SLOTS(NUM_SLOTS)) track_table ();
  lr_fit_if fit ();

  lr_stream_if #(.T(dump_t)) dump ();
  lr_stream_if #(.T(point_t)) points ();
  lr_stream_if #(.T(ref_plan_t)) ref_plan ();
  lr_stream_if #(.T(point_word_t)) ref_entries ();
  lr_stream_if #(.T(norm_point_t)) norm_points ();
  lr_stream_if #(.T(norm_point_t)) trace_points ();
  lr_stream_if #(.T(norm_point_t)) filter_points ();
  lr_stream_if #(.T(deriv_point_t)) deriv_points ();
  lr_stream_if #(.T(cand_t)) cands ();
  lr_stream_if #(.T(rec_beat_t)) seg_records ();
  lr_stream_if #(.T(rec_beat_t)) dip_records ();
  lr_stream_if #(.T(rec_beat_t)) sweep_end_records ();
  lr_stream_if #(.T(rec_beat_t)) pulse_end_records ();
  lr_stream_if #(.T(rec_beat_t)) shot_records ();
  lr_stream_if #(.T(rec_beat_t)) readout_records ();
  lr_stream_if #(.T(rec_beat_t)) trace_records ();
  lr_stream_if #(.T(rec_beat_t)) report_records ();
  lr_stream_if #(.T(rec_beat_t)) assign_records ();
  lr_stream_if #(.T(rec_beat_t)) track_records ();

  logic        sweep_desc_error;
  logic        sweep_chain_done;
  logic        dip_chain_done;
  logic        assign_done;
  logic        assign_idle;
  logic        track_done;
  logic        sweep_units_idle;
  point_word_t norm_fit_word;

  logic        pulse_desc_error;
  logic        pulse_chain_done;
  logic        shot_drop;
  logic        pulse_program_error;
  prog_error_t pulse_program_cause;

  // SEARCH AND TRACK HAND-OFF
  assign track_windows.windows_on = windows.windows_on;
  assign research_windows.windows_on = windows.windows_on;
  assign assign_table.active = tone_table.active;
  assign assign_table.pending = tone_table.pending;
  assign track_table.active = tone_table.active;
  assign track_table.pending = tone_table.pending;

  lr_top_glue u_glue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lo_lock              (lo_lock),
      .trigger_in           (trigger_in),
      .lo_locked            (lo_locked),
      .trigger_seen         (trigger_seen),
      .sweep_kind           (sweep_job.desc.kind),
      .track_window_valid   (track_windows.valid),
      .track_window_ready   (track_windows.ready),
      .track_window_data    (track_windows.data),
      .research_window_valid(research_windows.valid),
      .research_window_ready(research_windows.ready),
      .research_window_data (research_windows.data),
      .window_valid         (windows.valid),
      .window_ready         (windows.ready),
      .window_data          (windows.data),
      .track_done           (track_done),
      .assign_done          (assign_done),
      .sweep_chain_done     (sweep_chain_done),
      .track_commit         (track_table.commit),
      .track_commit_slot    (track_table.commit_slot),
      .track_commit_entry   (track_table.commit_entry),
      .assign_commit        (assign_table.commit),
      .assign_commit_slot   (assign_table.commit_slot),
      .assign_commit_entry  (assign_table.commit_entry),
      .commit               (tone_table.commit),
      .commit_slot          (tone_table.commit_slot),
      .commit_entry         (tone_table.commit_entry)
  );

  // REGISTERS AND JOB QUEUE
  logic        host_mem_wr;
  logic [ 1:0] host_mem_sel;
  logic [15:0] host_mem_addr;
  logic [31:0] host_mem_wdata;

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

  // ERROR MONITOR
  // A job ends only once the tone table commits and the fit of its last
  // window are over.
  assign sweep_units_idle = assign_idle && fit.idle;

  lr_err_mon #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_err_mon (
      .clk             (clk),
      .rst_n           (rst_n),
      .sweep_job       (sweep_job),
      .pulse_job       (pulse_job),
      .verdict         (seg_verdict),
      .lo_locked       (lo_locked),
      .err_events      (err_events),
      .norm_points     (norm_points),
      .cands           (cands),
      .sweep_desc_error(sweep_desc_error),
      .sweep_chain_done(sweep_chain_done),
      .sweep_units_idle(sweep_units_idle),
      .ring_idle       (dma_csr.ring_idle),
      .ring_size       (dma_csr.ring_size),

      .pulse_desc_error   (pulse_desc_error),
      .pulse_chain_done   (pulse_chain_done),
      .pulse_program_error(pulse_program_error),
      .pulse_program_cause(pulse_program_cause),
      .pulse_records_idle (pulse_cmd.records_idle),
      .pulse_result       (pulse_cmd.result_valid),
      .sweep_records      (sweep_end_records),
      .pulse_records      (pulse_end_records)
  );

  // TONE GENERATOR
  lr_tone_gen #(
      .NUM_SLOTS(NUM_SLOTS),
      .LANES    (LANES)
  ) u_tone_gen (
      .clk        (clk),
      .rst_n      (rst_n),
      .sweep_tone (sweep_tone),
      .pulse_tone (pulse_tone),
      .pulse_state(pulse_state),
      .phasor     (phasor),
      .dac_i      (dac_i),
      .dac_q      (dac_q),
      .dac_valid  (dac_valid)
  );

  // DEMODULATOR ARRAY
  lr_demod #(
      .NUM_SLOTS(NUM_SLOTS),
      .LANES    (LANES)
  ) u_demod (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (sweep_job.halt),
      .adc_i    (adc_i),
      .adc_q    (adc_q),
      .adc_over (adc_over),
      .adc_valid(adc_valid),
      .phasor   (phasor),
      .ctrl     (demod_ctrl),
      .acq      (acq),
      .dump     (dump)
  );

  // SWEEP SEQUENCER
  lr_sweep_seq #(
      .NUM_SLOTS(NUM_SLOTS),
      .LANES    (LANES)
  ) u_sweep_seq (
      .clk        (clk),
      .rst_n      (rst_n),
      .job        (sweep_job),
      .tone       (sweep_tone),
      .pulse_state(pulse_state),
      .demod      (demod_ctrl),
      .dump       (dump),
      .lo_locked  (lo_locked),
      .verdict    (seg_verdict),
      .tone_table (tone_table),
      .points     (points),
      .seg_records(seg_records),
      .ref_plan   (ref_plan),
      .window     (windows),
      .desc_error (sweep_desc_error)
  );

  // NORMALIZER
  lr_normalizer #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_normalizer (
      .clk        (clk),
      .rst_n      (rst_n),
      .job        (sweep_job),
      .points     (points),
      .ref_entries(ref_entries),
      .out        (norm_points),
      .fit_word   (norm_fit_word)
  );

  lr_stream_fork #(
      .WIDTH($bits(norm_point_t))
  ) u_norm_fork (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (sweep_job.halt),
      .in_valid(norm_points.valid),
      .in_ready(norm_points.ready),
      .in_data (norm_points.data),
      .a_valid (trace_points.valid),
      .a_ready (trace_points.ready),
      .a_data  (trace_points.data),
      .b_valid (filter_points.valid),
      .b_ready (filter_points.ready),
      .b_data  (filter_points.data)
  );

  // DERIVATIVE FILTER AND DIP DETECTOR
  lr_deriv_filter #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_deriv_filter (
      .clk       (clk),
      .rst_n     (rst_n),
      .windows_on(windows.windows_on),
      .job       (sweep_job),
      .in        (filter_points),
      .out       (deriv_points)
  );

  lr_dip_detect #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_dip_detect (
      .clk       (clk),
      .rst_n     (rst_n),
      .windows_on(windows.windows_on),
      .job       (sweep_job),
      .in        (deriv_points),
      .cands     (cands),
      .chain_done(dip_chain_done)
  );

  // TRACKING DECISIONS
  lr_track #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .job          (sweep_job),
      .cands        (cands),
      .points       (points),
      .cand_overflow(err_events.cand_overflow),
      .chain_done   (dip_chain_done),
      .window       (track_windows),
      .tone_table   (track_table),
      .records      (track_records),
      .fit          (fit),
      .report_idle  (dma_csr.ring_idle[RING_REPORT]),
      .report_head  (dma_csr.ring_head[RING_REPORT]),
      .done         (track_done)
  );

  // CIRCLE FIT
  lr_circle_fit #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_circle_fit (
      .clk       (clk),
      .rst_n     (rst_n),
      .job       (sweep_job),
      .points    (norm_points),
      .point_word(norm_fit_word),
      .results   (fit)
  );

  // BIN ASSIGNER
  // A search ends when the assigner has reported and committed, a track job
  // when the dip detector is done.
  lr_bin_assign #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_bin_assign (
      .clk           (clk),
      .rst_n         (rst_n),
      .job           (sweep_job),
      .cands         (cands),
      .chain_done    (dip_chain_done),
      .host_mem_wr   (host_mem_wr),
      .host_mem_sel  (host_mem_sel),
      .host_mem_addr (host_mem_addr),
      .host_mem_wdata(host_mem_wdata),
      .windows       (research_windows),
      .tone_table    (assign_table),
      .records       (assign_records),
      .assign_done   (assign_done),
      .cand_drop     (err_events.cand_overflow),
      .idle          (assign_idle)
  );


  lr_cand_record u_cand_record (
      .clk    (clk),
      .rst_n  (rst_n),
      .job    (sweep_job),
      .cands  (cands),
      .records(dip_records)
  );

  // RECORDS
  lr_trace_pack #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_trace_pack (
      .clk       (clk),
      .rst_n     (rst_n),
      .job       (sweep_job),
      .points    (trace_points),
      .windows_on(windows.windows_on),
      .records   (trace_records)
  );

  localparam int unsigned REPORT_INPUTS = 5;

  logic      [REPORT_INPUTS-1:0] report_valid;
  logic      [REPORT_INPUTS-1:0] report_ready;
  rec_beat_t                     report_data  [REPORT_INPUTS];

  assign report_valid = {
    track_records.valid,
    assign_records.valid,
    sweep_end_records.valid,
    dip_records.valid,
    seg_records.valid
  };
  assign report_data[0] = seg_records.data;
  assign report_data[1] = dip_records.data;
  assign report_data[2] = sweep_end_records.data;
  assign report_data[3] = assign_records.data;
  assign report_data[4] = track_records.data;
  assign seg_records.ready = report_ready[0];
  assign dip_records.ready = report_ready[1];
  assign sweep_end_records.ready = report_ready[2];
  assign assign_records.ready = report_ready[3];
  assign track_records.ready = report_ready[4];

  lr_rec_mux #(
      .INPUTS(REPORT_INPUTS)
  ) u_report_mux (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (sweep_job.halt),
      .in_valid(report_valid),
      .in_ready(report_ready),
      .in_data (report_data),
      .out     (report_records)
  );

  // READOUT ENGINE
  lr_readout #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_readout (
      .clk           (clk),
      .rst_n         (rst_n),
      .job           (pulse_job),
      .cmd           (pulse_cmd),
      .tone_table    (tone_table),
      .tone          (pulse_tone),
      .acq           (acq),
      .busy          (pulse_state.busy),
      .host_mem_wr   (host_mem_wr),
      .host_mem_sel  (host_mem_sel),
      .host_mem_addr (host_mem_addr),
      .host_mem_wdata(host_mem_wdata),
      .fb_mask       (fb_mask),
      .fb_valid      (fb_valid),
      .records       (shot_records),
      .shot_drop     (shot_drop)
  );

  localparam int unsigned READOUT_INPUTS = 2;

  logic      [READOUT_INPUTS-1:0] readout_valid;
  logic      [READOUT_INPUTS-1:0] readout_ready;
  rec_beat_t                      readout_data  [READOUT_INPUTS];

  assign readout_valid = {pulse_end_records.valid, shot_records.valid};
  assign readout_data[0] = shot_records.data;
  assign readout_data[1] = pulse_end_records.data;
  assign shot_records.ready = readout_ready[0];
  assign pulse_end_records.ready = readout_ready[1];

  lr_rec_mux #(
      .INPUTS(READOUT_INPUTS)
  ) u_readout_mux (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (pulse_job.halt),
      .in_valid(readout_valid),
      .in_ready(readout_ready),
      .in_data (readout_data),
      .out     (readout_records)
  );

  // FEEDBACK SEQUENCER
  lr_fb_seq #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_fb_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .job           (pulse_job),
      .cmd           (pulse_cmd),
      .busy          (pulse_state.busy),
      .quiet         (pulse_state.quiet),
      .trigger_seen  (trigger_seen),
      .trigger_out   (trigger_out),
      .host_mem_wr   (host_mem_wr),
      .host_mem_sel  (host_mem_sel),
      .host_mem_addr (host_mem_addr),
      .host_mem_wdata(host_mem_wdata),
      .desc_error    (pulse_desc_error),
      .finished      (pulse_chain_done),
      .program_error (pulse_program_error),
      .error_cause   (pulse_program_cause)
  );

  // DMA ENGINE
  lr_dma u_dma (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .sweep_job       (sweep_job),
      .pulse_job       (pulse_job),
      .csr             (dma_csr),
      .ref_plan        (ref_plan),
      .ref_entries     (ref_entries),
      .trace_records   (trace_records),
      .report_records  (report_records),
      .readout_records (readout_records),
      .engine_shot_drop(shot_drop),
      .err_events      (err_events)
  );

  // These wait for the pulse side, which will consume them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic pulse_side_unused;
  assign pulse_side_unused = ^{phasor.valid, phasor.sweep_owned};
  /* verilator lint_on UNUSEDSIGNAL */


endmodule
