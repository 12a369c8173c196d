// Magnitude and full-turn angle of a signed vector through the vectoring CORDIC.
module lr_fit_vector
  import lr_fit_pkg::*;
(
    input  logic                       clk,
    input  logic signed [VECTOR_W-1:0] in_x,       // within +-(2^(VECTOR_W-1) - 1)
    input  logic signed [VECTOR_W-1:0] in_y,
    output logic        [RADIUS_W-1:0] magnitude,  // gain-scaled, LATENCY cycles after the input
    output logic        [ ANGLE_W-1:0] angle       // turns times 2^32
);

  localparam int unsigned IN_W = VECTOR_W - 1;
  localparam int unsigned OUT_W = IN_W + 2 + VECTOR_GUARD;
  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1) << (ANGLE_W - 1);

  // FOLD
  logic [IN_W-1:0] fold_x;
  logic [IN_W-1:0] fold_y;
  logic            left     [VECTOR_ITERATIONS+1];  // x negative
  logic            below    [VECTOR_ITERATIONS+1];  // y negative

  always_ff @(posedge clk) begin
    fold_x   <= IN_W'(in_x[VECTOR_W-1] ? -in_x : in_x);
    fold_y   <= IN_W'(in_y[VECTOR_W-1] ? -in_y : in_y);
    left[0]  <= in_x[VECTOR_W-1];
    below[0] <= in_y[VECTOR_W-1];
  end

  for (genvar stage = 1; stage <= VECTOR_ITERATIONS; stage++) begin : g_quadrant
    always_ff @(posedge clk) begin
      left[stage]  <= left[stage-1];
      below[stage] <= below[stage-1];
    end
  end

  // CORDIC
  logic [  OUT_W-1:0] scaled;
  logic [ANGLE_W-1:0] first_quadrant;

  lr_norm_vector #(
      .IN_W      (IN_W),
      .GUARD     (VECTOR_GUARD),
      .ITERATIONS(VECTOR_ITERATIONS),
      .ANGLE_ON  (1'b1)
  ) u_vector (
      .clk      (clk),
      .in_x     (fold_x),
      .in_y     (fold_y),
      .magnitude(scaled),
      .angle    (first_quadrant)
  );

  // UNFOLD
  always_ff @(posedge clk) begin
    magnitude <= RADIUS_W'(scaled >> VECTOR_GUARD);
    case ({
      left[VECTOR_ITERATIONS], below[VECTOR_ITERATIONS]
    })
      2'b00:   angle <= first_quadrant;
      2'b01:   angle <= -first_quadrant;
      2'b10:   angle <= HALF_TURN - first_quadrant;
      default: angle <= first_quadrant - HALF_TURN;
    endcase
  end

endmodule
