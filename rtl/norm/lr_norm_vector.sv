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

  // DIRECTION COPIES
  // The sign of y picks add or subtract for every bit of both words. Each
  // stage keeps its own copy of that sign for each half of each word, and
  // synthesis keeps the copies apart, because one register cannot drive both
  // words in time.
  typedef struct packed {
    logic [1:0] for_x;
    logic [1:0] for_y;
  } turn_t;

  vector_t pipe[ITERATIONS+1];
  turn_t   turn[  ITERATIONS];

  assign pipe[0].x = $signed({{(DATA_W - IN_W - GUARD) {1'b0}}, in_x, {GUARD{1'b0}}});
  assign pipe[0].y = $signed({{(DATA_W - IN_W - GUARD) {1'b0}}, in_y, {GUARD{1'b0}}});
  assign turn[0]   = '0;  // first-quadrant input

  // CORDIC STAGES
  // One iteration per stage, as in the rotation. Each add is split by a carry
  // select so that no carry chain spans the word.
  for (genvar stage = 0; stage < ITERATIONS; stage++) begin : g_stage
    vector_t next;

    lr_norm_split_add #(
        .WIDTH(DATA_W)
    ) u_add_x (
        .a       (pipe[stage].x),
        .b       (pipe[stage].y >>> stage),
        .subtract(turn[stage].for_x),
        .sum     (next.x)
    );

    lr_norm_split_add #(
        .WIDTH(DATA_W)
    ) u_add_y (
        .a       (pipe[stage].y),
        .b       (pipe[stage].x >>> stage),
        .subtract(~turn[stage].for_y),
        .sum     (next.y)
    );

    always_ff @(posedge clk) begin
      pipe[stage+1] <= next;
    end

    if (stage < ITERATIONS - 1) begin : g_turn
      (* keep = "true" *)
      always_ff @(posedge clk) begin
        turn[stage+1] <= {4{next.y[DATA_W-1]}};
      end
    end
  end

  assign magnitude = OUT_W'(pipe[ITERATIONS].x);

endmodule
