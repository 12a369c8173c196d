// Pipelined CORDIC in vectoring mode that returns the gain-scaled magnitude of a first-quadrant vector.
module lr_norm_vector #(
    parameter  int unsigned IN_W   = 23,
    parameter  int unsigned GUARD  = 3,
    localparam int unsigned OUT_W  = IN_W + 2 + GUARD,
    localparam int unsigned DATA_W = OUT_W + 1
) (
    input  logic             clk,
    input  logic [ IN_W-1:0] in_x,
    input  logic [ IN_W-1:0] in_y,
    output logic [OUT_W-1:0] magnitude
);

  localparam int unsigned ITERATIONS = 12;

  typedef struct packed {
    logic signed [DATA_W-1:0] x;
    logic signed [DATA_W-1:0] y;
  } vector_t;

  function automatic vector_t micro_vector(vector_t v, int unsigned n);
    vector_t result;
    if (!v.y[DATA_W-1]) begin
      result.x = v.x + (v.y >>> n);
      result.y = v.y - (v.x >>> n);
    end else begin
      result.x = v.x - (v.y >>> n);
      result.y = v.y + (v.x >>> n);
    end
    return result;
  endfunction

  vector_t pipe[ITERATIONS+1];

  assign pipe[0].x = $signed({{(DATA_W - IN_W - GUARD) {1'b0}}, in_x, {GUARD{1'b0}}});
  assign pipe[0].y = $signed({{(DATA_W - IN_W - GUARD) {1'b0}}, in_y, {GUARD{1'b0}}});

  // CORDIC STAGES
  // One iteration per stage, as in the rotation.
  for (genvar stage = 0; stage < ITERATIONS; stage++) begin : g_stage
    always_ff @(posedge clk) begin
      pipe[stage+1] <= micro_vector(pipe[stage], stage);
    end
  end

  assign magnitude = OUT_W'(pipe[ITERATIONS].x);

endmodule
