// Record framing of the candidate formatter.
module lr_cand_record_checker
  import lr_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         halt,
    input logic                         cands_valid,
    input logic                         cands_ready,
    input logic                         records_valid,
    input logic                         records_ready,
    input logic [$bits(rec_beat_t)-1:0] records_data,
    input logic [                  1:0] beat
);

  // Checks start after the first reset, because a clock edge may come before
  // it in simulation and the state is random until then.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Properties that compare two cycles also sample rst_n, so that no attempt
  // compares a cycle before a reset with one after it. The disable covers only
  // the cycles with rst_n low, and a reset may be a single cycle.

  rec_beat_t word;
  assign word = records_data;

  // HANDSHAKE
  records_valid_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt)
      rst_n && records_valid && !records_ready && !halt |=> records_valid)
  else $error("record valid dropped before ready");

  records_data_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt)
      rst_n && records_valid && !records_ready && !halt |=> $stable(
      records_data
  ))
  else $error("record word changed while waiting");

  // FRAMING
  taken_with_last :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt) cands_valid && cands_ready |-> word.last)
  else $error("candidate taken before the last record word");

  header_first :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt)
      records_valid && beat == 2'd0 |-> word.data[7:0] == REC_DIP && word.data[15:8] == 8'(REC_DIP_WORDS))
  else $error("DIP record does not start with its header");

endmodule

bind lr_cand_record lr_cand_record_checker u_lr_cand_record_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .halt         (job.halt),
    .cands_valid  (cands.valid),
    .cands_ready  (cands.ready),
    .records_valid(records.valid),
    .records_ready(records.ready),
    .records_data (records.data),
    .beat         (beat)
);
