// Access rules of the one-read one-write RAM wrapper.
module lr_ram_2p_checker #(
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  // The wrapper has no reset, so its enables come from flops that may still
  // hold a random start state at the first clock edge, when the reset of
  // their owner takes effect. Checks start at the second edge. The initial
  // value is for simulation only.
  logic started;

  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // COLLISIONS
  no_read_of_written_word :
  assert property (@(posedge clk) disable iff (!started) !(wr_en && rd_en && wr_addr == rd_addr))
  else $error("read and write of one word in one cycle");

endmodule

bind lr_ram_2p lr_ram_2p_checker #(
    .DEPTH(DEPTH)
) u_lr_ram_2p_checker (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
