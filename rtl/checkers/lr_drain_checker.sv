// Bound on the cycles a unit may still act after its side's halt.
module lr_drain_checker #(
    parameter int unsigned BOUND = 0,  // cycles after the halt cycle
    parameter string UNIT = "unit"
) (
    input logic clk,
    input logic rst_n,
    input logic halt,
    input logic start,
    input logic busy  // any output of the unit that acts for the job
);

  // Checks start after the first reset, because a clock edge may come before
  // it in simulation and the state is random until then.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // CYCLES SINCE THE HALT
  // A later halt of the same job counts again from its own cycle.
  logic       draining;
  logic [5:0] since;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      draining <= 1'b0;
      since    <= '0;
    end else if (halt) begin
      draining <= 1'b1;
      since    <= '0;
    end else if (draining && since != '1) begin
      since <= since + 1'b1;
    end
  end

  drained :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || start || halt)
                   draining && (7'(since) + 7'd1 > 7'(BOUND)) |-> !busy)
  else $error("%s still busy %0d cycles after the halt", UNIT, since + 1);

endmodule
