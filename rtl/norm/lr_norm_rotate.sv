// Rotates a complex value by a phase angle with a quadrant step and a pipelined CORDIC, the last sum unregistered.
module lr_norm_rotate #(
    parameter int unsigned IN_W = 24,
    parameter int unsigned GUARD = 4,
    localparam int unsigned OUT_W = IN_W + 2,  // CORDIC gain and the quadrant step
    localparam int unsigned DATA_W = OUT_W + GUARD
) (
    input  logic                    clk,
    input  logic signed [ IN_W-1:0] in_i,
    input  logic signed [ IN_W-1:0] in_q,
    input  logic        [     31:0] angle,  // turns times 2^32
    output logic signed [OUT_W-1:0] out_i,
    output logic signed [OUT_W-1:0] out_q
);

  localparam int unsigned ITERATIONS = 14;

  // atan(2^-n) in turns times 2^32
  localparam logic [31:0] ATAN[ITERATIONS] = '{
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
      32'd83443
  };

  typedef struct packed {
    logic signed [DATA_W-1:0] x;
    logic signed [DATA_W-1:0] y;
    logic signed [31:0]       rest;  // angle still to turn
  } vector_t;

  // DIRECTION COPIES
  // The sign of the rest picks add or subtract for every bit of x, y and the
  // rest. Each stage keeps its own copy of that sign for each half of each
  // word, and synthesis keeps the copies apart, because one register cannot
  // drive all three words in time.
  typedef struct packed {
    logic [1:0] for_x;
    logic [1:0] for_y;
    logic [1:0] for_rest;
  } turn_t;

  logic        [       1:0] quadrant;
  vector_t                  pipe     [  ITERATIONS];
  /* verilator lint_off UNUSEDSIGNAL */
  vector_t                  last;  // the rest of the last iteration is not needed
  /* verilator lint_on UNUSEDSIGNAL */
  turn_t                    turn     [  ITERATIONS];
  logic signed [DATA_W-1:0] wide_i;
  logic signed [DATA_W-1:0] wide_q;

  // QUADRANT STEP
  // The angle is split into the nearest multiple of a quarter turn and a
  // residue within an eighth of a turn, which the CORDIC covers.
  assign quadrant = angle[31:30] + 2'(angle[29]);
  assign wide_i   = DATA_W'(in_i) <<< GUARD;
  assign wide_q   = DATA_W'(in_q) <<< GUARD;

  always_ff @(posedge clk) begin
    case (quadrant)
      2'd0: begin
        pipe[0].x <= wide_i;
        pipe[0].y <= wide_q;
      end
      2'd1: begin
        pipe[0].x <= -wide_q;
        pipe[0].y <= wide_i;
      end
      2'd2: begin
        pipe[0].x <= -wide_i;
        pipe[0].y <= -wide_q;
      end
      default: begin
        pipe[0].x <= wide_q;
        pipe[0].y <= -wide_i;
      end
    endcase
    pipe[0].rest <= 32'($signed(angle[29:0]));
  end

  (* keep = "true" *)
  always_ff @(posedge clk) begin
    turn[0] <= {6{angle[29]}};
  end

  // CORDIC STAGES
  // One iteration per stage, because two shift-and-add iterations in a row
  // do not fit the clock at the slow corner. Each add is split by a carry
  // select so that no carry chain spans the word.
  for (genvar stage = 0; stage < ITERATIONS; stage++) begin : g_stage
    vector_t next;

    lr_norm_split_add #(
        .WIDTH(DATA_W)
    ) u_add_x (
        .a       (pipe[stage].x),
        .b       (pipe[stage].y >>> stage),
        .subtract(~turn[stage].for_x),
        .sum     (next.x)
    );

    lr_norm_split_add #(
        .WIDTH(DATA_W)
    ) u_add_y (
        .a       (pipe[stage].y),
        .b       (pipe[stage].x >>> stage),
        .subtract(turn[stage].for_y),
        .sum     (next.y)
    );

    lr_norm_split_add #(
        .WIDTH(32)
    ) u_add_rest (
        .a       (pipe[stage].rest),
        .b       (ATAN[stage]),
        .subtract(~turn[stage].for_rest),
        .sum     (next.rest)
    );

    if (stage < ITERATIONS - 1) begin : g_next
      always_ff @(posedge clk) begin
        pipe[stage+1] <= next;
      end

      (* keep = "true" *)
      always_ff @(posedge clk) begin
        turn[stage+1] <= {6{next.rest[31]}};
      end
    end else begin : g_last
      assign last = next;
    end
  end

  // The last sums go to the operand registers of the complex multiplier,
  // which hold them in place of a register stage here.
  assign out_i = OUT_W'(last.x >>> GUARD);
  assign out_q = OUT_W'(last.y >>> GUARD);

endmodule
