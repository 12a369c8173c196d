// Formal harness of the pacer: same-slot spacing and no stall beyond it.
module lr_pacer_fv #(
    parameter  int unsigned NUM_SLOTS = 4,
    parameter  int unsigned SPACING   = 32,
    localparam int unsigned SLOT_BITS = $clog2(NUM_SLOTS)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 flush,
    input logic                 in_valid,
    input logic [SLOT_BITS-1:0] in_slot,
    input logic                 sink_ready
);

  // RESET SEQUENCE
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // UNIT
  logic in_ready;
  logic accept;

  lr_pacer #(
      .NUM_SLOTS(NUM_SLOTS),
      .SPACING  (SPACING)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .in_valid  (in_valid),
      .in_slot   (in_slot),
      .sink_ready(sink_ready),
      .in_ready  (in_ready),
      .accept    (accept)
  );

  // CYCLES SINCE EACH SLOT'S LAST ACCEPT
  // Saturates at SPACING, where the slot is free again.
  localparam int unsigned AGE_W = $clog2(SPACING + 1);

  logic [NUM_SLOTS-1:0][AGE_W-1:0] age;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      age <= '1;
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

  // PROPERTIES
  always_comb begin
    if (!first_cycle && rst_n && !flush) begin
      // same-slot accepts at least SPACING cycles apart
      assert (!accept || age[in_slot] >= AGE_W'(SPACING));
      // no refusal once the slot is old enough and the sink is ready
      assert (!(in_valid && sink_ready && age[in_slot] >= AGE_W'(SPACING)) || accept);
      // never ready without the sink
      assert (sink_ready || !in_ready);
    end
  end

endmodule
