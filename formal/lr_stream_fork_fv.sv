// Formal harness of the stream fork: each input transfer leaves once on each output.
module lr_stream_fork_fv #(
    parameter int unsigned WIDTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             a_ready,
    input logic             b_ready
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
  logic             in_ready;
  logic             a_valid;
  logic [WIDTH-1:0] a_data;
  logic             b_valid;
  logic [WIDTH-1:0] b_data;

  lr_stream_fork #(
      .WIDTH(WIDTH)
  ) u_dut (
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

  logic in_fire;
  logic a_fire;
  logic b_fire;

  assign in_fire = in_valid && in_ready;
  assign a_fire  = a_valid && a_ready;
  assign b_fire  = b_valid && b_ready;

  // SOURCE RULES
  // A waiting input keeps its valid and data until taken, except across a flush.
  logic             in_waiting;
  logic [WIDTH-1:0] in_data_past;

  always_ff @(posedge clk) begin
    in_waiting   <= rst_n && !flush && in_valid && !in_ready;
    in_data_past <= in_data;
  end

  always_comb begin
    if (!first_cycle && rst_n && !flush && in_waiting) begin
      assume (in_valid);
      assume (in_data == in_data_past);
    end
  end

  // TRANSFER COUNTS
  // Counts wrap, which keeps the difference exact while it stays below 8.
  logic [      2:0] in_count;
  logic [      2:0] a_count;
  logic [      2:0] b_count;
  logic             a_sent;  // the held input already went out on a
  logic             b_sent;
  logic [WIDTH-1:0] a_last;  // data of the latest transfer on a
  logic [WIDTH-1:0] b_last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_count <= '0;
      a_count  <= '0;
      b_count  <= '0;
      a_sent   <= 1'b0;
      b_sent   <= 1'b0;
    end else begin
      in_count <= in_count + 3'(in_fire);
      a_count  <= a_count + 3'(a_fire);
      b_count  <= b_count + 3'(b_fire);
      a_sent   <= !in_fire && (a_sent || a_fire);
      b_sent   <= !in_fire && (b_sent || b_fire);
    end
    if (a_fire) begin
      a_last <= a_data;
    end
    if (b_fire) begin
      b_last <= b_data;
    end
  end

  // PROPERTIES
  always_comb begin
    if (!first_cycle && rst_n && !flush) begin
      // each output carried every finished input exactly once, plus the held one if sent
      assert (a_count == in_count + 3'(a_sent));
      assert (b_count == in_count + 3'(b_sent));
      // an input completes only once both outputs have it
      assert (!in_fire || ((a_sent || a_fire) && (b_sent || b_fire)));
      // a sent input is not offered again, and what was sent is the held input
      assert (!(a_sent && a_valid));
      assert (!(b_sent && b_valid));
      assert (!a_sent || a_last == in_data);
      assert (!b_sent || b_last == in_data);
      assert (!a_valid || a_data == in_data);
      assert (!b_valid || b_data == in_data);
      // no extra stall: both sides ready passes the input in the same cycle
      assert (!(in_valid && a_ready && b_ready) || in_fire);
      assert (in_valid || !(a_valid || b_valid));
    end
  end

endmodule
