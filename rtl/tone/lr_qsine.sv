// Table value and linear correction of a first-quadrant sine, two cycles after the argument.
module lr_qsine
  import lr_pkg::*;
(
    input  logic                                    clk,
    input  logic        [QTABLE_ADDR_W+QCORR_W-1:0] argument,
    output logic        [               UNIT_W-2:0] value,
    output logic signed [                QCORR_W:0] correction
);

  localparam int unsigned PRODUCT_W = 2 * QCORR_W + 1;

  logic        [QTABLE_ADDR_W-1:0] index;
  logic        [       UNIT_W-2:0] table_value;
  logic        [      QCORR_W-1:0] table_slope;

  assign index = argument[QCORR_W+:QTABLE_ADDR_W];

  lr_qtable u_table (
      .index(index),
      .value(table_value),
      .slope(table_slope)
  );

  // TABLE REGISTERS
  // The table output goes straight into the registers of the slope product.
  // The fraction is offset binary, so flipping its top bit gives the signed
  // offset d = fraction - 128.
  logic        [ UNIT_W-2:0] value_held;
  logic        [QCORR_W-1:0] slope;
  logic signed [QCORR_W-1:0] offset;

  always_ff @(posedge clk) begin
    value_held <= table_value;
    slope      <= table_slope;
    offset     <= $signed({~argument[QCORR_W-1], argument[QCORR_W-2:0]});
  end

  // SLOPE PRODUCT
  // One 8 x 8 array with no adder behind it, so it keeps a single stage.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PRODUCT_W-1:0] product;  // the bits below the correction are dropped
  /* verilator lint_on UNUSEDSIGNAL */

  assign product = PRODUCT_W'(offset) * PRODUCT_W'($signed({1'b0, slope}));

  always_ff @(posedge clk) begin
    value      <= value_held;
    correction <= (QCORR_W + 1)'(product >>> QCORR_W);
  end

endmodule
