// Segment record emitter holding one two-word record.
module lr_sweep_record
  import lr_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        flush,
    input  logic                        push,
    input  logic      [      TAG_W-1:0] tag,
    input  logic      [SEG_INDEX_W-1:0] index,
    input  logic      [            7:0] aux,
    input  logic      [           63:0] body,
    output logic                        free,
    output logic                        out_valid,
    input  logic                        out_ready,
    output rec_beat_t                   out_beat
);

  logic               pending;
  logic               second;
  rec_header_t        header;
  logic        [63:0] header_word;
  logic        [63:0] body_word;

  assign free = !pending;
  assign out_valid = pending;
  assign out_beat.data = second ? body_word : header_word;
  assign out_beat.last = second;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pending     <= 1'b0;
      second      <= 1'b0;
      header_word <= '0;
      body_word   <= '0;
    end else if (push) begin
      pending     <= 1'b1;
      second      <= 1'b0;
      header_word <= header;
      body_word   <= body;
    end else if (out_valid && out_ready) begin
      if (second) begin
        pending <= 1'b0;
        second  <= 1'b0;
      end else begin
        second <= 1'b1;
      end
    end
  end

  always_comb begin
    header        = '0;
    header.kind   = REC_SEGMENT;
    header.length = 8'(REC_SEGMENT_WORDS);
    header.tag    = tag;
    header.aux    = aux;
    header.info   = 16'(index);
  end

endmodule
