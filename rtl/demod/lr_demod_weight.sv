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

  // Both operands are split in halves, so each partial product is at most
  // 13 by 9 bits and fits one cycle at the slow corner. A 24 by 9 product
  // in one cycle missed the clock by 5 ns.
  localparam int unsigned SUM_HALF_W = LANE_SUM_W / 2;
  localparam int unsigned WEIGHT_HALF_W = WEIGHT_W / 2;
  localparam int unsigned PARTIAL_W = SUM_HALF_W + WEIGHT_HALF_W + 2;

  logic signed [   SUM_HALF_W-1:0] sum_high;
  logic signed [     SUM_HALF_W:0] sum_low;
  logic signed [WEIGHT_HALF_W-1:0] weight_high;
  logic signed [  WEIGHT_HALF_W:0] weight_low;
  logic signed [    PARTIAL_W-1:0] partial_high_high;
  logic signed [    PARTIAL_W-1:0] partial_high_low;
  logic signed [    PARTIAL_W-1:0] partial_low_high;
  logic signed [    PARTIAL_W-1:0] partial_low_low;

  // PARTIAL PRODUCTS
  assign sum_high    = rounded[LANE_SUM_W-1:SUM_HALF_W];
  assign sum_low     = {1'b0, rounded[SUM_HALF_W-1:0]};
  assign weight_high = weight[WEIGHT_W-1:WEIGHT_HALF_W];
  assign weight_low  = {1'b0, weight[WEIGHT_HALF_W-1:0]};

  always_ff @(posedge clk) begin
    partial_high_high <= PARTIAL_W'(sum_high * weight_high);
    partial_high_low  <= PARTIAL_W'(sum_high * weight_low);
    partial_low_high  <= PARTIAL_W'(sum_low * weight_high);
    partial_low_low   <= PARTIAL_W'(sum_low * weight_low);
  end

  // COMBINE
  always_ff @(posedge clk) begin
    weighted <= (WEIGHTED_W'(partial_high_high) <<< (SUM_HALF_W + WEIGHT_HALF_W))
        + (WEIGHTED_W'(partial_high_low) <<< SUM_HALF_W)
        + (WEIGHTED_W'(partial_low_high) <<< WEIGHT_HALF_W)
        + WEIGHTED_W'(partial_low_low);
  end

endmodule
