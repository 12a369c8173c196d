// Add or subtract with a carry select between the lower and the upper half of the word.
module lr_norm_split_add #(
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned LOW_W  = WIDTH / 2,
    localparam int unsigned HIGH_W = WIDTH - LOW_W
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic [      1:0] subtract,  // copies for the lower and the upper half
    output logic [WIDTH-1:0] sum
);

  // The three partial sums are kept as written. Synthesis would otherwise
  // merge them back into one ripple chain across the word, which its own
  // layout estimate passes and the static timing of the netlist fails.
  logic [LOW_W-1:0] low_operand;
  logic [HIGH_W-1:0] high_operand;
  (* keep = "true" *) logic [LOW_W:0] low;
  (* keep = "true" *) logic [HIGH_W-1:0] high_zero;
  (* keep = "true" *) logic [HIGH_W-1:0] high_one;

  assign low_operand  = subtract[0] ? ~b[LOW_W-1:0] : b[LOW_W-1:0];
  assign high_operand = subtract[1] ? ~b[WIDTH-1:LOW_W] : b[WIDTH-1:LOW_W];
  assign low          = {1'b0, a[LOW_W-1:0]} + {1'b0, low_operand} + (LOW_W + 1)'(subtract[0]);
  assign high_zero    = a[WIDTH-1:LOW_W] + high_operand;
  assign high_one     = a[WIDTH-1:LOW_W] + high_operand + HIGH_W'(1);
  assign sum          = {low[LOW_W] ? high_one : high_zero, low[LOW_W-1:0]};

endmodule
