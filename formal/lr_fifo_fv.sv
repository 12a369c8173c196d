// Formal harness of the flop FIFO: occupancy and one tracked item.
module lr_fifo_fv #(
    parameter  int unsigned WIDTH   = 4,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             pick        // marks the pushed item to follow
);

  // RESET SEQUENCE
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // UNIT
  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  lr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // REFERENCE OCCUPANCY
  logic [COUNT_W:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held <= '0;
    end else begin
      held <= held + (COUNT_W + 1)'(push) - (COUNT_W + 1)'(pop);
    end
  end

  // TRACKED ITEM
  // One pushed item, chosen freely, is followed by its distance from the head.
  // It must leave exactly when it reaches the head, with its own data, so
  // nothing ahead of it was lost, duplicated or reordered.
  logic               tracking;
  logic               tracked_done;
  logic [  WIDTH-1:0] tracked_data;
  logic [COUNT_W-1:0] ahead;  // items in front of the tracked one
  logic               take;

  assign take = push && pick && !tracking && !tracked_done;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tracking     <= 1'b0;
      tracked_done <= 1'b0;
      tracked_data <= '0;
      ahead        <= '0;
    end else if (take) begin
      tracking     <= 1'b1;
      tracked_data <= in_data;
      ahead        <= count - COUNT_W'(pop);
    end else if (tracking && pop) begin
      if (ahead == '0) begin
        tracking     <= 1'b0;
        tracked_done <= 1'b1;
      end else begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (!first_cycle && rst_n && !flush) begin
      assert (held <= (COUNT_W + 1)'(DEPTH));
      assert ((COUNT_W + 1)'(count) == held);
      assert (in_ready == (count != COUNT_W'(DEPTH)));
      assert (out_valid == (count != '0));
      assert (!tracking || ahead < count);
      // the tracked item leaves with its data when it reaches the head
      assert (!(tracking && ahead == '0) || (out_valid && out_data == tracked_data));
    end
  end

endmodule
