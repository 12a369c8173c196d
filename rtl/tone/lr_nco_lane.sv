// Unit cosine and sine of one lane phase, the sum of a base and an offset, three cycles after them.
module lr_nco_lane
  import lr_pkg::*;
(
    input  logic                      clk,
    input  logic        [PHASE_W-1:0] base,
    input  logic        [PHASE_W-1:0] offset,
    output logic signed [ UNIT_W-1:0] cosine,
    output logic signed [ UNIT_W-1:0] sine,
    output logic signed [ UNIT_W-1:0] cosine_next,  // the values that the outputs take next
    output logic signed [ UNIT_W-1:0] sine_next
);

  localparam int unsigned ARGUMENT_W = QTABLE_ADDR_W + QCORR_W;

  // The phase is added here, so that the adder and the sine tables are timed
  // as one path inside the module.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [   PHASE_W-1:0] phase;  // bits below the correction are dropped by design
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ARGUMENT_W-1:0] argument;
  logic        [    UNIT_W-2:0] direct_table;
  logic signed [     QCORR_W:0] direct_correction;
  logic        [    UNIT_W-2:0] mirror_table;
  logic signed [     QCORR_W:0] mirror_correction;
  logic        [    UNIT_W-2:0] direct_value;  // s(p)
  logic        [    UNIT_W-2:0] mirror_value;  // s(~p)
  logic        [           1:0] quadrant_held;
  logic        [           1:0] quadrant;
  logic        [    UNIT_W-1:0] sine_magnitude;
  logic        [    UNIT_W-1:0] cosine_magnitude;

  // TABLE LOOKUPS
  assign phase = base + offset;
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
    quadrant_held <= phase[PHASE_W-1:PHASE_W-2];
    quadrant      <= quadrant_held;
  end

  // QUADRANT UNFOLD
  // The correction keeps every s(x) within 0 to 32767, so 15 bits hold the sum.
  assign direct_value = direct_table + (UNIT_W - 1)'(direct_correction);
  assign mirror_value = mirror_table + (UNIT_W - 1)'(mirror_correction);

  assign sine_magnitude = {1'b0, quadrant[0] ? mirror_value : direct_value};
  assign cosine_magnitude = {1'b0, quadrant[0] ? direct_value : mirror_value};

  assign sine_next = quadrant[1] ? -$signed(sine_magnitude) : $signed(sine_magnitude);
  assign cosine_next = (quadrant[1] ^ quadrant[0]) ? -$signed(cosine_magnitude) :
      $signed(cosine_magnitude);

  always_ff @(posedge clk) begin
    sine   <= sine_next;
    cosine <= cosine_next;
  end

endmodule
