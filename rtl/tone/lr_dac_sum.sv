// Sum of every slot's scaled tone for one lane and component, rounded to a saturated DAC sample.
module lr_dac_sum
  import lr_pkg::*;
#(
    parameter  int unsigned NUM_SLOTS = 16,
    localparam int unsigned SCALED_W  = AMP_W + UNIT_W + MAX_ATTEN
) (
    input  logic                                      clk,
    input  logic                                      enable,    // pipeline filled after reset
    input  logic signed [NUM_SLOTS-1:0][SCALED_W-1:0] scaled,
    output logic signed [ SAMPLE_W-1:0]               sample,
    output logic                                      saturated
);

  localparam int unsigned PAIRS = MAX_SLOTS / 2;
  localparam int unsigned SUM_W = SCALED_W + $clog2(NUM_SLOTS);
  localparam int unsigned ROUND_SHIFT = AMP_W + UNIT_W + MAX_ATTEN - SAMPLE_W - 1;
  localparam logic signed [SUM_W-1:0] ROUND_BIAS = SUM_W'(1) <<< (ROUND_SHIFT - 1);
  localparam int unsigned ROUNDED_W = SUM_W - ROUND_SHIFT;
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  logic signed [MAX_SLOTS-1:0][SUM_W-1:0] padded;
  logic signed [    PAIRS-1:0][SUM_W-1:0] pair_sum;
  logic signed [    SUM_W-1:0]            total;
  logic signed [ROUNDED_W-1:0]            rounded;
  logic                                   overflow;

  // SLOT PAIRS
  // The first stage after the scaling multipliers adds one level only.
  always_comb begin
    padded = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      padded[slot] = SUM_W'($signed(scaled[slot]));
    end
  end

  always_ff @(posedge clk) begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_sum[pair] <= padded[2*pair] + padded[2*pair+1];
    end
  end

  // TOTAL, ROUNDING AND SATURATION
  assign total = ((pair_sum[0] + pair_sum[1]) + (pair_sum[2] + pair_sum[3]))
               + ((pair_sum[4] + pair_sum[5]) + (pair_sum[6] + pair_sum[7] + ROUND_BIAS));
  assign rounded = ROUNDED_W'(total >>> ROUND_SHIFT);
  assign overflow = (rounded > ROUNDED_W'(SAMPLE_MAX)) || (rounded < ROUNDED_W'(SAMPLE_MIN));

  always_ff @(posedge clk) begin
    if (!enable) begin
      sample    <= '0;
      saturated <= 1'b0;
    end else begin
      saturated <= overflow;
      if (rounded > ROUNDED_W'(SAMPLE_MAX)) begin
        sample <= SAMPLE_MAX;
      end else if (rounded < ROUNDED_W'(SAMPLE_MIN)) begin
        sample <= SAMPLE_MIN;
      end else begin
        sample <= SAMPLE_W'(rounded);
      end
    end
  end

endmodule
