// Table value and linear correction of a first-quadrant sine, one cycle of latency.
module lr_qsine
  import lr_pkg::*;
(
    input  logic                                    clk,
    input  logic        [QTABLE_ADDR_W+QCORR_W-1:0] argument,
    output logic        [               UNIT_W-2:0] value,
    output logic signed [                QCORR_W:0] correction
);

  localparam int unsigned PRODUCT_W = 2 * QCORR_W;

  logic        [QTABLE_ADDR_W-1:0] index;
  logic        [      QCORR_W-1:0] fraction;
  logic        [       UNIT_W-2:0] table_value;
  logic        [      QCORR_W-1:0] slope;
  logic        [    PRODUCT_W-1:0] product;
  logic signed [      PRODUCT_W:0] correction_full;

  assign index    = argument[QCORR_W+:QTABLE_ADDR_W];
  assign fraction = argument[QCORR_W-1:0];

  lr_qtable u_table (
      .index(index),
      .value(table_value),
      .slope(slope)
  );

  // The fraction is offset binary, so the signed correction is (fraction - 128) * slope / 256.
  assign product = fraction * slope;
  assign correction_full = $signed(
      {1'b0, product}
  ) - $signed(
      {2'b00, slope, {(QCORR_W - 1) {1'b0}}}
  );

  always_ff @(posedge clk) begin
    value      <= table_value;
    correction <= (QCORR_W + 1)'(correction_full >>> QCORR_W);
  end

endmodule
