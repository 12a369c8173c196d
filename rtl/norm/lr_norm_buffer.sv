// Output buffer of the normalizer that grants input credit so no ready path enters the pipeline.
module lr_norm_buffer #(
    parameter  int unsigned DEPTH    = 64,
    parameter  int unsigned META_W   = 116,
    parameter  int unsigned RESULT_W = 89,
    localparam int unsigned PTR_W    = $clog2(DEPTH),
    localparam int unsigned COUNT_W  = $clog2(DEPTH + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                flush,
    output logic                space,         // a point may be accepted in this cycle
    input  logic                meta_write,    // point accepted
    input  logic [  META_W-1:0] meta_data,
    input  logic                result_write,  // same point leaving the pipeline
    input  logic [RESULT_W-1:0] result_data,
    output logic                out_valid,
    input  logic                out_ready,
    output logic [  META_W-1:0] out_meta,
    output logic [RESULT_W-1:0] out_result
);

  localparam int unsigned STAGE_DEPTH = 4;
  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);

  logic [        PTR_W-1:0] meta_ptr;
  logic [        PTR_W-1:0] result_ptr;
  logic [        PTR_W-1:0] read_ptr;
  logic [      COUNT_W-1:0] outstanding;  // accepted and not yet handed out
  logic [      COUNT_W-1:0] stored;  // results in RAM and not yet read
  logic                     read;
  logic                     read_pending;
  logic                     pop;
  logic [STAGE_COUNT_W-1:0] stage_count;
  logic [       META_W-1:0] read_meta;
  logic [     RESULT_W-1:0] read_result;
  /* verilator lint_off UNUSEDSIGNAL */
  // The credit keeps the output stage from filling, which the bound checker
  // asserts on this signal.
  logic                     stage_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign space = (outstanding != COUNT_W'(DEPTH));
  assign pop = out_valid && out_ready;
  assign read  = (stored != '0) && ((STAGE_COUNT_W + 1)'(stage_count) + (STAGE_COUNT_W + 1)'(read_pending)
                                    < (STAGE_COUNT_W + 1)'(STAGE_DEPTH));

  // POINTERS AND COUNTS
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      meta_ptr     <= '0;
      result_ptr   <= '0;
      read_ptr     <= '0;
      outstanding  <= '0;
      stored       <= '0;
      read_pending <= 1'b0;
    end else begin
      if (meta_write) begin
        meta_ptr <= meta_ptr + 1'b1;
      end
      if (result_write) begin
        result_ptr <= result_ptr + 1'b1;
      end
      if (read) begin
        read_ptr <= read_ptr + 1'b1;
      end
      read_pending <= read;
      if (meta_write && !pop) begin
        outstanding <= outstanding + 1'b1;
      end else if (pop && !meta_write) begin
        outstanding <= outstanding - 1'b1;
      end
      if (result_write && !read) begin
        stored <= stored + 1'b1;
      end else if (read && !result_write) begin
        stored <= stored - 1'b1;
      end
    end
  end

  // STORAGE
  // The pointers advance in step with DEPTH a power of two. A word is read
  // only after its result was written in an earlier cycle, and the credit
  // keeps the metadata writer DEPTH entries behind, so no word is read and
  // written in one cycle.
  lr_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(META_W)
  ) u_meta_ram (
      .clk    (clk),
      .wr_en  (meta_write),
      .wr_addr(meta_ptr),
      .wr_data(meta_data),
      .rd_en  (read),
      .rd_addr(read_ptr),
      .rd_data(read_meta)
  );

  lr_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(RESULT_W)
  ) u_result_ram (
      .clk    (clk),
      .wr_en  (result_write),
      .wr_addr(result_ptr),
      .wr_data(result_data),
      .rd_en  (read),
      .rd_addr(read_ptr),
      .rd_data(read_result)
  );

  // OUTPUT STAGE
  lr_fifo #(
      .WIDTH(META_W + RESULT_W),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (read_pending),
      .in_ready (stage_ready),
      .in_data  ({read_meta, read_result}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data ({out_meta, out_result}),
      .count    (stage_count)
  );

endmodule
