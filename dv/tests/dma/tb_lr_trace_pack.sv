// Flat-port wrapper around the trace record packer for its unit test.
module tb_lr_trace_pack
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start,
    input  logic                  halt,
    input  logic                  trace_enable,
    input  logic                  comb,
    input  logic                  windows_on,
    input  logic [ MAX_SLOTS-1:0] slot_mask,
    input  logic [     TAG_W-1:0] tag,
    input  logic                  point_valid,
    output logic                  point_ready,
    input  logic [AXI_DATA_W-1:0] point_word,
    input  logic [    SLOT_W-1:0] point_slot_pos,
    input  logic [    STEP_W-1:0] point_step,
    output logic                  rec_valid,
    input  logic                  rec_ready,
    output logic [AXI_DATA_W-1:0] rec_data,
    output logic                  rec_last
);

  lr_job_if job ();
  lr_stream_if #(.T(norm_point_t)) points ();
  lr_stream_if #(.T(rec_beat_t)) records ();

  always_comb begin
    job.start             = start;
    job.active            = 1'b1;
    job.desc              = '0;
    job.desc.trace_enable = trace_enable;
    job.desc.comb         = comb;
    job.desc.slot_mask    = slot_mask;
    job.desc.tag          = tag;
    job.cfg               = '0;
    job.abort             = 1'b0;
    job.halt              = halt;
    job.done              = 1'b0;
    job.status            = DONE_OK;
    points.valid          = point_valid;
    points.data           = '0;
    points.data.word      = point_word;
    points.data.slot_pos  = point_slot_pos;
    points.data.slot      = point_slot_pos;
    points.data.step      = point_step;
    records.ready         = rec_ready;
  end

  assign point_ready = points.ready;
  assign rec_valid   = records.valid;
  assign rec_data    = records.data.data;
  assign rec_last    = records.data.last;

  lr_trace_pack #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_pack (
      .clk       (clk),
      .rst_n     (rst_n),
      .job       (job.unit),
      .points    (points.sink),
      .windows_on(windows_on),
      .records   (records.source)
  );

endmodule
