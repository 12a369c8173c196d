// Small flop queue that takes up to two entries per cycle and gives one.
module lr_dip_queue #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 4,  // a power of two, the pointers wrap
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               push_first,
    input  logic [  WIDTH-1:0] first_data,
    input  logic               push_second,  // only together with push_first
    input  logic [  WIDTH-1:0] second_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count,
    output logic [COUNT_W-1:0] count_next  // count after this clock, before a reset or flush
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [  WIDTH-1:0] entry   [DEPTH];
  logic [  PTR_W-1:0] wr_ptr;
  logic [  PTR_W-1:0] rd_ptr;
  logic               pop;
  logic [  PTR_W-1:0] wr_next;
  logic [COUNT_W-1:0] pushes;

  assign out_valid = (count != '0);
  assign out_data  = entry[rd_ptr];
  assign pop       = out_valid && out_ready;
  assign pushes    = COUNT_W'(push_first) + COUNT_W'(push_first && push_second);
  assign wr_next   = wr_ptr + 1'b1;
  assign count_next = count + pushes - COUNT_W'(pop);

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      wr_ptr <= wr_ptr + PTR_W'(pushes);
      rd_ptr <= rd_ptr + PTR_W'(pop);
      count  <= count_next;
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push_first) begin
      entry[wr_ptr] <= first_data;
    end
    if (push_first && push_second) begin
      entry[wr_next] <= second_data;
    end
  end

endmodule
