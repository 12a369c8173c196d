// Per-slot spacing guard that holds a stream's ready low until the slot's previous point is old enough.
module lr_pacer #(
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned SPACING = 32,
    localparam int unsigned SLOT_BITS = $clog2(NUM_SLOTS),
    localparam int unsigned AGE_W = $clog2(SPACING)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush,
    input  logic                 in_valid,
    input  logic [SLOT_BITS-1:0] in_slot,
    input  logic                 sink_ready,  // ready of the unit behind the pacer
    output logic                 in_ready,    // ready seen by the source
    output logic                 accept
);

  logic [NUM_SLOTS-1:0][AGE_W-1:0] wait_count;
  logic                            slot_free;

  assign slot_free = (wait_count[in_slot] == '0);
  assign in_ready  = sink_ready && slot_free;
  assign accept    = in_valid && in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wait_count <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (accept && (in_slot == SLOT_BITS'(slot))) begin
          wait_count[slot] <= AGE_W'(SPACING - 1);
        end else if (wait_count[slot] != '0) begin
          wait_count[slot] <= wait_count[slot] - 1'b1;
        end
      end
    end
  end

endmodule
