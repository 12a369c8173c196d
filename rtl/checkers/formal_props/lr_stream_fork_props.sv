// Each input transfer of the stream fork leaves once on each output.
module lr_stream_fork_props #(
    parameter int unsigned WIDTH = 64
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             a_valid,
    input logic             a_ready,
    input logic [WIDTH-1:0] a_data,
    input logic             b_valid,
    input logic             b_ready,
    input logic [WIDTH-1:0] b_data
);

  logic in_fire;
  logic a_fire;
  logic b_fire;
  logic a_sent;  // the held input already went out on a
  logic b_sent;

  assign in_fire = in_valid && in_ready;
  assign a_fire  = a_valid && a_ready;
  assign b_fire  = b_valid && b_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      a_sent <= 1'b0;
      b_sent <= 1'b0;
    end else begin
      a_sent <= !in_fire && (a_sent || a_fire);
      b_sent <= !in_fire && (b_sent || b_fire);
    end
  end

  // Checks start after the first reset, which may follow a clock edge.
  // The initial value is for simulation only.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // EXACTLY ONCE
  a_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush) a_sent |-> !a_valid)
  else $error("fork offers an input on a twice");

  b_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush) b_sent |-> !b_valid)
  else $error("fork offers an input on b twice");

  both_before_done :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush)
      in_fire |-> (a_sent || a_fire) && (b_sent || b_fire))
  else $error("fork took an input that one output did not get");

  // DATA AND STALLS
  a_carries_input :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush)
      a_valid |-> in_valid && (a_data == in_data))
  else $error("fork output a does not carry the input");

  b_carries_input :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush)
      b_valid |-> in_valid && (b_data == in_data))
  else $error("fork output b does not carry the input");

  no_extra_stall :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush)
      in_valid && a_ready && b_ready |-> in_ready)
  else $error("fork stalled with both outputs ready");

endmodule

bind lr_stream_fork lr_stream_fork_props #(
    .WIDTH(WIDTH)
) u_lr_stream_fork_props (
    .clk     (clk),
    .rst_n   (rst_n),
    .flush   (flush),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data (in_data),
    .a_valid (a_valid),
    .a_ready (a_ready),
    .a_data  (a_data),
    .b_valid (b_valid),
    .b_ready (b_ready),
    .b_data  (b_data)
);
