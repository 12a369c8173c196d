// Conversion of a floating-point value to a rounded and saturated fixed-point result, four cycles.
module lr_fit_fstore
  import lr_fit_pkg::*;
(
    input  logic                      clk,
    input  logic                      load,
    input  fit_float_t                a,
    input  logic signed [IMM_W-1:0]   scale,  // the result is round(a * 2^scale)
    output logic        [STORE_W-1:0] result  // signed, three cycles after load
);

  localparam int unsigned WIDE_W = STORE_W + 1;  // one more bit below for the rounding
  localparam int unsigned LEFT_MAX = STORE_W - FLT_MANT_W;
  localparam int unsigned RIGHT_MAX = FLT_MANT_W + 2;
  localparam logic [STORE_W-1:0] MOST = {1'b0, {(STORE_W - 1) {1'b1}}};

  // WEIGHT
  logic signed [ FLT_MANT_W-1:0] mant;
  logic signed [FLT_EXP_W:0] weight;

  always_ff @(posedge clk) begin
    if (load) begin
      mant   <= a.mant;
      weight <= (FLT_EXP_W + 1)'(a.exp) + (FLT_EXP_W + 1)'(scale);
    end
  end

  // SHIFT
  // The value is kept with one bit below the result's lowest, and values
  // beyond the result's range are marked for saturation.
  logic signed [WIDE_W-1:0] wide;
  logic signed [WIDE_W-1:0] aligned;
  logic                     over;
  logic                     negative;

  assign wide = {WIDE_W'(mant)} <<< 1;

  always_ff @(posedge clk) begin
    negative <= mant[FLT_MANT_W-1];
    over     <= 1'b0;
    if (mant == '0) begin
      aligned <= '0;
    end else if (weight > $signed((FLT_EXP_W + 1)'(LEFT_MAX))) begin
      aligned <= '0;
      over    <= 1'b1;
    end else if (weight >= 0) begin
      aligned <= wide <<< weight[5:0];
    end else if (weight < -$signed((FLT_EXP_W + 1)'(RIGHT_MAX))) begin
      aligned <= mant[FLT_MANT_W-1] ? '1 : '0;
    end else begin
      aligned <= wide >>> 6'(-weight);
    end
  end

  // ROUND
  // Adding one half and dropping the extra bit rounds halves up.
  logic signed [STORE_W-1:0] rounded;
  logic                      over_late;
  logic                      negative_late;

  always_ff @(posedge clk) begin
    rounded       <= STORE_W'((aligned + $signed(WIDE_W'(1))) >>> 1);
    over_late     <= over;
    negative_late <= negative;
  end

  assign result = over_late ? (negative_late ? ~MOST : MOST) : rounded;

endmodule
