// Fixed-length register chain for data that travels beside the arithmetic.
module lr_norm_delay #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned STAGES = 1
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] in,
    output logic [WIDTH-1:0] out
);

  logic [STAGES-1:0][WIDTH-1:0] chain;

  always_ff @(posedge clk) begin
    chain[0] <= in;
    for (int stage = 1; stage < STAGES; stage++) begin
      chain[stage] <= chain[stage-1];
    end
  end

  assign out = chain[STAGES-1];

endmodule
