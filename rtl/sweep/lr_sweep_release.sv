// Release stage of the point stream with row and same-slot spacing of 32 cycles.
module lr_sweep_release
  import lr_pkg::*;
#(
    parameter  int unsigned NUM_SLOTS = 16,
    parameter  int unsigned OUT_DEPTH = 4,
    localparam int unsigned SLOT_BITS = $clog2(NUM_SLOTS),
    localparam int unsigned OUT_W     = $clog2(OUT_DEPTH + 1),
    localparam int unsigned WAIT_W    = $clog2(MIN_STEP_CYCLES)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               in_push,
    input  point_t             in_point,
    output logic   [OUT_W-1:0] count,
    output logic               out_valid,
    input  logic               out_ready,
    output point_t             out_point
);

  logic                               head_valid;
  point_t                             head;
  logic                               accept;
  logic                               row_open;
  logic                               slot_open;
  logic   [   WAIT_W-1:0]             row_wait;
  logic   [NUM_SLOTS-1:0][WAIT_W-1:0] slot_wait;

  lr_fifo #(
      .WIDTH($bits(point_t)),
      .DEPTH(OUT_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_push),
      /* verilator lint_off PINCONNECTEMPTY */
      // Room is kept by the drain side, which counts its read in flight
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (in_point),
      .out_valid(head_valid),
      .out_ready(accept),
      .out_data (head),
      .count    (count)
  );

  // GUARDS
  // Both guards only open while the head waits, so valid never drops before its transfer.
  assign row_open  = (head.slot_pos != '0) || (row_wait == '0);
  assign slot_open = (slot_wait[head.slot[SLOT_BITS-1:0]] == '0);
  assign out_valid = head_valid && row_open && slot_open;
  assign accept    = out_valid && out_ready;
  assign out_point = head;

  // ROW SPACING
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      row_wait <= '0;
    end else if (accept && (head.slot_pos == '0)) begin
      row_wait <= WAIT_W'(MIN_STEP_CYCLES - 1);
    end else if (row_wait != '0) begin
      row_wait <= row_wait - 1'b1;
    end
  end

  // SAME-SLOT SPACING
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      slot_wait <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (accept && (head.slot[SLOT_BITS-1:0] == SLOT_BITS'(slot))) begin
          slot_wait[slot] <= WAIT_W'(MIN_STEP_CYCLES - 1);
        end else if (slot_wait[slot] != '0) begin
          slot_wait[slot] <= slot_wait[slot] - 1'b1;
        end
      end
    end
  end

endmodule
