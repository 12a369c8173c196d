// The pacer holds a point back only for its own slot's spacing.
module lr_pacer_stall_props #(
    parameter  int unsigned NUM_SLOTS = 16,
    parameter  int unsigned SPACING   = 32,
    localparam int unsigned SLOT_BITS = $clog2(NUM_SLOTS),
    localparam int unsigned AGE_W     = $clog2(SPACING + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 flush,
    input logic                 in_valid,
    input logic [SLOT_BITS-1:0] in_slot,
    input logic                 sink_ready,
    input logic                 in_ready,
    input logic                 accept
);

  // Cycles since each slot's last accept, saturating where the slot is free again
  logic [NUM_SLOTS-1:0][AGE_W-1:0] age;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      age <= {NUM_SLOTS{AGE_W'(SPACING)}};
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (accept && in_slot == SLOT_BITS'(slot)) begin
          age[slot] <= AGE_W'(1);
        end else if (age[slot] < AGE_W'(SPACING)) begin
          age[slot] <= age[slot] + 1'b1;
        end
      end
    end
  end

  // Checks start after the first reset, which may follow a clock edge.
  // The initial value is for simulation only.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // STALLS
  no_extra_stall :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || flush)
      in_valid && sink_ready && (age[in_slot] >= AGE_W'(SPACING)) |-> accept)
  else $error("pacer held a point whose slot was free");

  ready_needs_sink :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) in_ready |-> sink_ready)
  else $error("pacer ready without the sink");

endmodule

bind lr_pacer lr_pacer_stall_props #(
    .NUM_SLOTS(NUM_SLOTS),
    .SPACING  (SPACING)
) u_lr_pacer_stall_props (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .in_valid  (in_valid),
    .in_slot   (in_slot),
    .sink_ready(sink_ready),
    .in_ready  (in_ready),
    .accept    (accept)
);
