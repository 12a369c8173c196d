// Formats each accepted dip candidate as a four-word DIP record.
module lr_cand_record
  import lr_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          lr_job_if.unit      job,
          lr_stream_if.sink   cands,
          lr_stream_if.source records
);

  logic        [1:0] beat;
  cand_t             cand;
  rec_header_t       header;
  rec_beat_t         word;
  logic              send;

  assign cand = cands.data;
  assign send = records.valid && records.ready;

  // The candidate is taken only with the last word, so a record is never
  // left half written behind a taken candidate.
  assign cands.ready = send && (beat == 2'(REC_DIP_WORDS - 1));
  assign records.valid = cands.valid;

  // BEAT COUNTER
  always_ff @(posedge clk) begin
    if (!rst_n || job.halt) begin
      beat <= '0;
    end else if (send) begin
      beat <= beat + 1'b1;
    end
  end

  // WORDS
  always_comb begin
    header        = '0;
    header.kind   = REC_DIP;
    header.length = 8'(REC_DIP_WORDS);
    header.tag    = job.desc.tag;
    header.aux    = 8'(cand.slot);
    header.info   = 16'(cand.step);

    word.last     = (beat == 2'(REC_DIP_WORDS - 1));
    case (beat)
      2'd0: word.data = header;
      2'd1: word.data = {cand.width, cand.frac, cand.freq};
      2'd2: word.data = {cand.prominence, cand.depth};
      default: word.data = {cand.noise, cand.flags, 4'b0, cand.slot, 6'b0, cand.step};
    endcase
  end

  assign records.data = word;

endmodule
