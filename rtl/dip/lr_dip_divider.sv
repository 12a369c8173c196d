// Pipelined restoring divider taking one request per cycle.
module lr_dip_divider #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned QUOT_W = 16,
    parameter int unsigned PAD_STAGES = 0  // extra output delay to line up with a longer divider
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              flush,
    input  logic              in_valid,
    input  logic [ WIDTH-1:0] numerator,
    input  logic [ WIDTH-1:0] denominator,
    output logic              out_valid,
    output logic [QUOT_W-1:0] quotient
);

  localparam int unsigned REM_W = WIDTH + 1;

  logic [QUOT_W:0]             valid;
  logic [QUOT_W:0][ REM_W-1:0] remainder;
  logic [QUOT_W:0][ WIDTH-1:0] divisor;
  logic [QUOT_W:0][QUOT_W-1:0] bits;
  logic [QUOT_W:0]             saturated;

  // VALID CHAIN
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid <= '0;
    end else begin
      valid <= {valid[QUOT_W-1:0], in_valid};
    end
  end

  // A numerator at or above the divisor, a zero divisor included, gives all
  // ones, which is the largest fraction the quotient can show.
  always_ff @(posedge clk) begin
    remainder[0] <= REM_W'(numerator);
    divisor[0]   <= denominator;
    bits[0]      <= '0;
    saturated[0] <= numerator >= denominator;
    for (int stage = 1; stage <= QUOT_W; stage++) begin
      logic [REM_W:0] trial;
      trial = {remainder[stage-1], 1'b0} - {2'b0, divisor[stage-1]};
      if (!trial[REM_W]) begin
        remainder[stage] <= REM_W'(trial);
        bits[stage]      <= {bits[stage-1][QUOT_W-2:0], 1'b1};
      end else begin
        remainder[stage] <= {remainder[stage-1][REM_W-2:0], 1'b0};
        bits[stage]      <= {bits[stage-1][QUOT_W-2:0], 1'b0};
      end
      divisor[stage]   <= divisor[stage-1];
      saturated[stage] <= saturated[stage-1];
    end
  end

  // OUTPUT DELAY
  logic [QUOT_W-1:0] result;
  assign result = saturated[QUOT_W] ? '1 : bits[QUOT_W];

  if (PAD_STAGES == 0) begin : g_direct
    assign out_valid = valid[QUOT_W];
    assign quotient  = result;
  end else begin : g_padded
    logic [PAD_STAGES-1:0]             pad_valid;
    logic [PAD_STAGES-1:0][QUOT_W-1:0] pad_quotient;

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        pad_valid <= '0;
      end else begin
        pad_valid[0] <= valid[QUOT_W];
        for (int stage = 1; stage < PAD_STAGES; stage++) begin
          pad_valid[stage] <= pad_valid[stage-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      pad_quotient[0] <= result;
      for (int stage = 1; stage < PAD_STAGES; stage++) begin
        pad_quotient[stage] <= pad_quotient[stage-1];
      end
    end

    assign out_valid = pad_valid[PAD_STAGES-1];
    assign quotient  = pad_quotient[PAD_STAGES-1];
  end

endmodule
