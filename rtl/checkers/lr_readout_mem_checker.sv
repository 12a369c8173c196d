// Port sharing between the host loader and the row reads of a readout memory.
module lr_readout_mem_checker (
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic load_in_range,
    input logic read,
    input logic merge
);

  // Checks start after the first reset, which may follow a clock edge.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // LOADER AND ROW READS
  // A row read takes the port from the loader, and the host word is then
  // lost. A play reads its first row in its issue cycle, so both cycles of a
  // load are checked, not only those of an active play.
  load_read_alone :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) load && load_in_range |-> !read)
  else $error("row read in the cycle of a host load, the host word is lost");

  merge_write_alone :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) merge |-> !read)
  else $error("row read in the merge cycle of a host load, the host word is lost");

endmodule

bind lr_readout_mem lr_readout_mem_checker u_lr_readout_mem_checker (
    .clk(clk),
    .rst_n(rst_n),
    .load(load),
    .load_in_range(load_in_range),
    .read(read),
    .merge(merge)
);
