// Rounded readout lane sum multiplied by its weight, three cycles of latency.
module lr_demod_weight
  import lr_pkg::*;
#(
    localparam int unsigned WEIGHTED_W = LANE_SUM_W + WEIGHT_W
) (
    input  logic                         clk,
    input  logic signed [LANE_SUM_W-1:0] rounded,   // operands of the next cycle
    input  logic signed [  WEIGHT_W-1:0] weight,
    output logic signed [WEIGHTED_W-1:0] weighted
);

  // Both operands are split in halves inside the multiplier, so each
  // partial product is at most 13 by 9 bits. A 24 by 9 product in one cycle
  // missed the clock by 5 ns.
  lr_mul #(
      .A_W(LANE_SUM_W),
      .B_W(WEIGHT_W)
  ) u_mul (
      .clk (clk),
      .load(1'b1),
      .a   (rounded),
      .b   (weight),
      .p   (weighted)
  );

endmodule
