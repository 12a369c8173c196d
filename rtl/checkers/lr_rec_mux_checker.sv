// Assertions on the record merger.
module lr_rec_mux_checker
  import lr_pkg::*;
#(
    parameter  int unsigned INPUTS = 3,
    localparam int unsigned SEL_W  = (INPUTS > 1) ? $clog2(INPUTS) : 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            flush,
    input logic               [INPUTS-1:0] in_valid,
    input logic               [INPUTS-1:0] in_ready,
    input rec_beat_t                       in_data [INPUTS],
          lr_stream_if.source              out,
    input logic               [ SEL_W-1:0] owner,
    input logic                            locked,
    input logic               [ SEL_W-1:0] pick,
    input logic                            push
);

  // Checks start after the first reset, which may follow a clock edge.
  // The initial value is for simulation only.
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

  // HANDSHAKES
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush)
                   rst_n && out.valid && !out.ready && !flush |=> flush || (out.valid && $stable(
      out.data
  )))
  else $error("merged record beat changed before it was taken");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) $onehot0(
      in_ready
  ) && ((in_ready & ~in_valid) == '0))
  else $error("ready given to an idle input or to several inputs");

  // RECORDS STAY WHOLE
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush) locked && push |-> pick == owner)
  else $error("another input took the output in the middle of a record");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush)
                   rst_n && push && !in_data[pick].last && !flush |=> flush || (locked && owner == $past(
      pick
  )))
  else $error("merger lost the owner of an open record");

endmodule

bind lr_rec_mux lr_rec_mux_checker #(.INPUTS(INPUTS)) u_checker (.*);
