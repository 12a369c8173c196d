// Packs each row of normalizer points into one trace record.
module lr_trace_pack
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic               clk,
    input logic               rst_n,
          lr_job_if.unit      job,
          lr_stream_if.sink   points,
    input logic               windows_on,
          lr_stream_if.source records
);

  // JOB SETTINGS
  logic             enable;
  logic [ SLOT_W:0] row_points;  // K, points of a row
  logic [TAG_W-1:0] tag;
  logic [ SLOT_W:0] mask_count;
  logic [ SLOT_W:0] job_points;  // K of the job's own sweep

  always_comb begin
    mask_count = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      mask_count = mask_count + (SLOT_W + 1)'(job.desc.slot_mask[slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable     <= 1'b0;
      job_points <= '0;
      tag        <= '0;
    end else if (job.start) begin
      enable     <= job.desc.trace_enable;
      job_points <= (job.desc.comb && (job.desc.kind == JOB_SEARCH)) ? mask_count : (SLOT_W + 1)'(1);
      tag        <= job.desc.tag;
    end
  end

  // Re-search windows are single tones, so their rows hold one point. The
  // window pass starts only after every point of the job's own sweep has
  // been taken, so no open row changes its length.
  assign row_points = windows_on ? (SLOT_W + 1)'(1) : job_points;

  // ROW ASSEMBLY
  point_word_t              point_word;
  logic        [STEP_W-1:0] point_step;
  logic                     row_open;
  logic        [  SLOT_W:0] row_count;
  rec_header_t              header;
  rec_beat_t                beat;
  logic                     push;
  logic                     out_ready;
  logic                     word_last;

  assign point_word = points.data.word;
  assign point_step = points.data.step;
  assign word_last  = (row_count + 1'b1 == row_points);

  always_comb begin
    header        = '0;
    header.kind   = REC_TRACE;
    header.length = 8'(row_points) + 8'd1;
    header.tag    = tag;
    header.info   = 16'(point_step);
    if (row_open) begin
      beat.data = point_word;
      beat.last = word_last;
    end else begin
      beat.data = header;
      beat.last = 1'b0;
    end
  end

  assign push = enable && points.valid;
  assign points.ready = !enable || (row_open && out_ready);

  always_ff @(posedge clk) begin
    if (!rst_n || job.halt) begin
      row_open  <= 1'b0;
      row_count <= '0;
    end else if (push && out_ready) begin
      if (!row_open) begin
        row_open  <= 1'b1;
        row_count <= '0;
      end else if (word_last) begin
        row_open <= 1'b0;
      end else begin
        row_count <= row_count + 1'b1;
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] out_count;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  lr_fifo #(
      .WIDTH($bits(rec_beat_t)),
      .DEPTH(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (job.halt),
      .in_valid (push),
      .in_ready (out_ready),
      .in_data  (beat),
      .out_valid(records.valid),
      .out_ready(records.ready),
      .out_data (records.data),
      .count    (out_count)
  );

endmodule
