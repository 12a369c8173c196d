// Unit cosine and sine of one lane phase, two cycles after the phase.
module lr_nco_lane
  import lr_pkg::*;
(
    input  logic                      clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [PHASE_W-1:0] phase,   // bits below the correction are dropped by design
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed [ UNIT_W-1:0] cosine,
    output logic signed [ UNIT_W-1:0] sine
);

  localparam int unsigned ARGUMENT_W = QTABLE_ADDR_W + QCORR_W;

  logic        [ARGUMENT_W-1:0] argument;
  logic        [    UNIT_W-2:0] direct_table;
  logic signed [     QCORR_W:0] direct_correction;
  logic        [    UNIT_W-2:0] mirror_table;
  logic signed [     QCORR_W:0] mirror_correction;
  logic        [    UNIT_W-2:0] direct_value;  // s(p)
  logic        [    UNIT_W-2:0] mirror_value;  // s(~p)
  logic        [           1:0] quadrant;
  logic        [    UNIT_W-1:0] sine_magnitude;
  logic        [    UNIT_W-1:0] cosine_magnitude;

  // TABLE LOOKUPS
  assign argument = phase[PHASE_W-3-:ARGUMENT_W];

  lr_qsine u_direct (
      .clk(clk),
      .argument(argument),
      .value(direct_table),
      .correction(direct_correction)
  );

  lr_qsine u_mirror (
      .clk(clk),
      .argument(~argument),
      .value(mirror_table),
      .correction(mirror_correction)
  );

  always_ff @(posedge clk) begin
    quadrant <= phase[PHASE_W-1:PHASE_W-2];
  end

  // QUADRANT UNFOLD
  // The correction keeps every s(x) within 0 to 32767, so 15 bits hold the sum.
  assign direct_value = direct_table + (UNIT_W - 1)'(direct_correction);
  assign mirror_value = mirror_table + (UNIT_W - 1)'(mirror_correction);

  assign sine_magnitude = {1'b0, quadrant[0] ? mirror_value : direct_value};
  assign cosine_magnitude = {1'b0, quadrant[0] ? direct_value : mirror_value};

  always_ff @(posedge clk) begin
    sine   <= quadrant[1] ? -$signed(sine_magnitude) : $signed(sine_magnitude);
    cosine <= (quadrant[1] ^ quadrant[0]) ? -$signed(cosine_magnitude) : $signed(cosine_magnitude);
  end

endmodule
