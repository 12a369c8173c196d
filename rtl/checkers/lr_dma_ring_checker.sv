// Assertions on the record buffer and head pointer of one ring.
module lr_dma_ring_checker
  import lr_pkg::*;
#(
    parameter  int unsigned BUF_DEPTH = 32,
    localparam int unsigned PTR_W     = $clog2(BUF_DEPTH)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                halt,
    input logic                init,
    input logic                in_valid,
    input logic                in_ready,
    input rec_beat_t           in_data,
    input logic      [PTR_W:0] held,
    input logic      [PTR_W:0] avail,
    input logic                beat_pop,
    input logic                skip,
    input logic                claim,
    input logic                commit,
    input logic                rec_active,
    input logic      [    8:0] rec_left,
    input logic      [   23:0] head,
    input logic      [   23:0] alloc,
    input logic      [   23:0] size,
    input logic                req_grant,
    input logic                req_valid,
    input logic                track_ready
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

  // PRODUCER
  // The length in a header and the last flag of the producer must agree.
  logic [8:0] words_left;

  always_ff @(posedge clk) begin
    if (!rst_n || halt || init) begin
      words_left <= '0;
    end else if (in_valid && in_ready) begin
      if (words_left == '0) begin
        words_left <= 9'(in_data.data[15:8]) - 1'b1;
      end else begin
        words_left <= words_left - 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt || init)
                   in_valid && in_ready && (words_left == '0) |-> (in_data.data[15:8] != '0))
  else $error("record header with length zero");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt || init)
                   in_valid && in_ready |->
                   in_data.last == ((words_left == '0) ? (in_data.data[15:8] == 8'd1) : (words_left == 9'd1)))
  else $error("last flag disagrees with the header length");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt)
                   rst_n && in_valid && !in_ready && !halt && !init |=> halt || (in_valid && $stable(
      in_data
  )))
  else $error("producer changed a record beat before it was taken");

  // BUFFER
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) (held <= (PTR_W + 1)'(BUF_DEPTH)) && (avail <= held))
  else $error("record buffer pointers out of order");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !(beat_pop && skip))
  else $error("dropped and sent the same beat");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) beat_pop |-> (held != avail))
  else $error("sent a beat that no burst claimed");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) req_grant |-> req_valid && track_ready)
  else $error("burst granted without a request");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) claim |-> (avail != '0))
  else $error("burst claimed beats that are not buffered");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rec_active |-> (rec_left != '0))
  else $error("open record with nothing left");

  // POINTERS
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rst_n && !init && !commit |=> $stable(
      head
  ))
  else $error("head moved without a committed record");

  // A halt gives up every record that has not moved the head
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) (halt || init) |-> !commit)
  else $error("head moved in a halt or init cycle");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) halt && !init |=> (alloc == head) && !rec_active)
  else $error("placement did not restart at the head after a halt");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
                   (size != '0) && (size[2:0] == 3'b000) && $stable(
      size
  ) && !init |-> (alloc < size) && (head < size) && (alloc[2:0] == 3'b000))
  else $error("ring offset outside the ring");

endmodule

bind lr_dma_ring lr_dma_ring_checker #(.BUF_DEPTH(BUF_DEPTH)) u_checker (.*);
