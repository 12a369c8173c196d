// Data order of the flop FIFO against a queue model.
module lr_fifo_order_props #(
    parameter int unsigned WIDTH = 64
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  // QUEUE MODEL
  logic [WIDTH-1:0] expected      [$];
  logic [WIDTH-1:0] expected_head;
  logic             expected_any;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      expected.delete();
    end else begin
      if (out_valid && out_ready && expected.size() != 0) begin
        void'(expected.pop_front());
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
      end
    end
  end

  always_comb begin
    expected_any  = (expected.size() != 0);
    expected_head = expected_any ? expected[0] : '0;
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

  // ORDER
  head_in_order :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush)
      out_valid |-> expected_any && (out_data == expected_head))
  else $error("fifo head is not the oldest pushed item");

  nothing_hidden :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush)
      expected_any |-> out_valid)
  else $error("fifo holds an item but shows none");

endmodule

bind lr_fifo lr_fifo_order_props #(
    .WIDTH(WIDTH)
) u_lr_fifo_order_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
