// Pipelined CORDIC in vectoring mode that returns the gain-scaled magnitude of a first-quadrant vector.
module lr_norm_vector #(
    parameter  int unsigned IN_W       = 23,
    parameter  int unsigned GUARD      = 3,
    parameter  int unsigned ITERATIONS = 12,    // 1 to 24
    parameter  bit          ANGLE_ON   = 1'b0,  // also turn the angle, else the angle is zero
    localparam int unsigned OUT_W      = IN_W + 2 + GUARD,
    localparam int unsigned DATA_W     = OUT_W + 1
) (
    input  logic             clk,
    input  logic [ IN_W-1:0] in_x,
    input  logic [ IN_W-1:0] in_y,
    output logic [OUT_W-1:0] magnitude,
    output logic [     31:0] angle       // turns times 2^32, up to a quarter turn
);

  // atan(2^-n) in turns times 2^32
  localparam logic [31:0] ATAN[24] = '{
      32'd536870912,
      32'd316933406,
      32'd167458907,
      32'd85004756,
      32'd42667331,
      32'd21354465,
      32'd10679838,
      32'd5340245,
      32'd2670163,
      32'd1335087,
      32'd667544,
      32'd333772,
      32'd166886,
      32'd83443,
      32'd41722,
      32'd20861,
      32'd10430,
      32'd5215,
      32'd2608,
      32'd1304,
      32'd652,
      32'd326,
      32'd163,
      32'd81
  };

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

  vector_t     pipe      [ITERATIONS+1];
  turn_t       turn      [  ITERATIONS];
  logic [31:0] turned    [ITERATIONS+1];  // angle so far
  // Without ANGLE_ON the direction copies are tied off and never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        angle_turn[  ITERATIONS];
  /* verilator lint_on UNUSEDSIGNAL */

  assign turned[0]     = '0;
  assign angle_turn[0] = 1'b0;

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

    // The angle has its own pipeline and its own copy of the direction.
    if (ANGLE_ON) begin : g_angle
      logic [31:0] turned_next;

      lr_norm_split_add #(
          .WIDTH(32)
      ) u_add_angle (
          .a       (turned[stage]),
          .b       (ATAN[stage]),
          .subtract({2{angle_turn[stage]}}),
          .sum     (turned_next)
      );

      always_ff @(posedge clk) begin
        turned[stage+1] <= turned_next;
      end

      if (stage < ITERATIONS - 1) begin : g_angle_turn
        (* keep = "true" *)
        always_ff @(posedge clk) begin
          angle_turn[stage+1] <= next.y[DATA_W-1];
        end
      end
    end else begin : g_no_angle
      assign turned[stage+1] = '0;
      if (stage < ITERATIONS - 1) begin : g_angle_turn
        assign angle_turn[stage+1] = 1'b0;
      end
    end
  end

  assign magnitude = OUT_W'(pipe[ITERATIONS].x);
  assign angle     = turned[ITERATIONS];

endmodule
