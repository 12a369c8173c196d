// Rounded readout lane sum multiplied by its weight, two cycles of latency.
module lr_demod_weight
  import lr_pkg::*;
#(
    localparam int unsigned WEIGHTED_W = LANE_SUM_W + WEIGHT_W
) (
    input  logic                         clk,
    input  logic signed [LANE_SUM_W-1:0] rounded,
    input  logic signed [  WEIGHT_W-1:0] weight,
    output logic signed [WEIGHTED_W-1:0] weighted
);

  localparam int unsigned HALF_W = WEIGHT_W / 2;
  localparam int unsigned PARTIAL_W = LANE_SUM_W + HALF_W + 1;

  logic signed [   HALF_W-1:0] weight_high;
  logic signed [     HALF_W:0] weight_low;
  logic signed [PARTIAL_W-1:0] partial_high;
  logic signed [PARTIAL_W-1:0] partial_low;

  // PARTIAL PRODUCTS
  assign weight_high = weight[WEIGHT_W-1:HALF_W];
  assign weight_low  = {1'b0, weight[HALF_W-1:0]};

  always_ff @(posedge clk) begin
    partial_high <= rounded * weight_high;
    partial_low  <= rounded * weight_low;
  end

  // COMBINE
  always_ff @(posedge clk) begin
    weighted <= (WEIGHTED_W'(partial_high) <<< HALF_W) + WEIGHTED_W'(partial_low);
  end

endmodule
