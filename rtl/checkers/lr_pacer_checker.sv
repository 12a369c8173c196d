// Same-slot spacing seen through the pacer.
module lr_pacer_checker #(
    parameter  int unsigned NUM_SLOTS = 16,
    parameter  int unsigned SPACING   = 32,
    localparam int unsigned SLOT_BITS = $clog2(NUM_SLOTS)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 flush,
    input logic                 accept,
    input logic [SLOT_BITS-1:0] in_slot
);

  logic [NUM_SLOTS-1:0][15:0] age;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      age <= '1;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (accept && in_slot == SLOT_BITS'(slot)) begin
          age[slot] <= '0;
        end else if (age[slot] != '1) begin
          age[slot] <= age[slot] + 1'b1;
        end
      end
    end
  end

  // Checks start after the first reset, which may follow a clock edge.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // SPACING
  slot_spacing :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush)
      accept |-> age[in_slot] >= 16'(SPACING - 1))
  else $error("two points of one slot closer than the spacing");

endmodule

bind lr_pacer lr_pacer_checker #(
    .NUM_SLOTS(NUM_SLOTS),
    .SPACING  (SPACING)
) u_lr_pacer_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .flush  (flush),
    .accept (accept),
    .in_slot(in_slot)
);
