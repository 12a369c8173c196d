// Two-way stream fork that hands every transfer to both outputs exactly once.
module lr_stream_fork #(
    parameter int unsigned WIDTH = 64
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             flush,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             a_valid,
    input  logic             a_ready,
    output logic [WIDTH-1:0] a_data,
    output logic             b_valid,
    input  logic             b_ready,
    output logic [WIDTH-1:0] b_data
);

  logic a_taken;
  logic b_taken;
  logic a_done;
  logic b_done;

  assign a_valid  = in_valid && !a_taken;
  assign b_valid  = in_valid && !b_taken;
  assign a_data   = in_data;
  assign b_data   = in_data;
  assign a_done   = a_taken || a_ready;
  assign b_done   = b_taken || b_ready;
  assign in_ready = a_done && b_done;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      a_taken <= 1'b0;
      b_taken <= 1'b0;
    end else if (in_valid && in_ready) begin
      a_taken <= 1'b0;
      b_taken <= 1'b0;
    end else begin
      if (a_valid && a_ready) begin
        a_taken <= 1'b1;
      end
      if (b_valid && b_ready) begin
        b_taken <= 1'b1;
      end
    end
  end

endmodule
