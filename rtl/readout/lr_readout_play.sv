// Play timing and envelope scaling of the pulse amplitudes, one envelope row per cycle.
module lr_readout_play
  import lr_pkg::*;
#(
    parameter  int unsigned NUM_SLOTS = 16,
    localparam int unsigned ROW_W     = NUM_SLOTS * WEIGHT_W
) (
    input logic clk,
    input logic rst_n,
    input logic halt,

    // Accepted play
    input logic                  start,
    input logic [ NUM_SLOTS-1:0] start_slots,
    input logic [ENV_ADDR_W-1:0] start_row,
    input logic [ ENV_LEN_W-1:0] start_length,

    input logic [NUM_SLOTS-1:0][AMP_W-1:0] entry_amp,  // the capture's next value

    // Envelope memory
    output logic                  env_read,
    output logic [ENV_ADDR_W-1:0] env_row,
    input  logic [     ROW_W-1:0] env_data,

    output logic                            active,
    output logic [NUM_SLOTS-1:0]            slots,
    output logic [NUM_SLOTS-1:0][AMP_W-1:0] amp
);

  localparam int unsigned TAIL = 3;  // active cycles beyond the length, up to the last amplitude
  localparam int unsigned SPAN_W = ENV_LEN_W + 1;
  localparam int unsigned PRODUCT_W = AMP_W + WEIGHT_W;
  localparam logic [ENV_LEN_W-1:0] MAX_LENGTH = ENV_LEN_W'(ENV_ROWS);

  // ROW COUNTERS
  // The first row is read in the issue cycle itself, so the read data can be
  // registered before the envelope multiply without moving the amplitude.
  logic                  start_read;
  logic [ ENV_LEN_W-1:0] length;
  logic [ ENV_LEN_W-1:0] rows_left;  // after the rows read so far
  logic [ENV_ADDR_W-1:0] next_row;
  logic [    SPAN_W-1:0] cycles_left;

  always_comb begin
    length = start_length;
    if (start_length == '0) begin
      length = ENV_LEN_W'(1);
    end else if (start_length > MAX_LENGTH) begin
      length = MAX_LENGTH;
    end
  end

  assign start_read = start && !halt;

  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      active      <= 1'b0;
      slots       <= '0;
      rows_left   <= '0;
      cycles_left <= '0;
      next_row    <= '0;
    end else if (start) begin
      active      <= 1'b1;
      slots       <= start_slots;
      rows_left   <= length - 1'b1;
      cycles_left <= SPAN_W'(length) + SPAN_W'(TAIL);
      next_row    <= start_row + 1'b1;
    end else if (active) begin
      cycles_left <= cycles_left - 1'b1;
      if (cycles_left == SPAN_W'(1)) begin
        active <= 1'b0;
        slots  <= '0;
      end
      if (env_read) begin
        rows_left <= rows_left - 1'b1;
        next_row  <= next_row + 1'b1;
      end
    end
  end

  assign env_read = start_read || (active && (rows_left != '0));
  assign env_row  = start ? start_row : next_row;

  // ENVELOPE SCALING
  // The row data go from the macro straight into the multipliers' operand
  // registers, because the macro's access time leaves no room for logic in
  // the same cycle. The rounding bias rides on the product's sum stage, and
  // only the slot mask follows the product register.
  logic [NUM_SLOTS-1:0] read_slots;
  logic [NUM_SLOTS-1:0] row_slots;
  logic [NUM_SLOTS-1:0] held_slots;
  logic [NUM_SLOTS-1:0] partial_slots;
  logic [NUM_SLOTS-1:0] product_slots;

  assign read_slots = start_read ? start_slots : slots;

  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      row_slots     <= '0;
      held_slots    <= '0;
      partial_slots <= '0;
      product_slots <= '0;
    end else begin
      row_slots     <= env_read ? read_slots : '0;
      held_slots    <= row_slots;
      partial_slots <= held_slots;
      product_slots <= partial_slots;
    end
  end

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_scale
    // Only the rounded upper half is kept, and the top bit is never set
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [PRODUCT_W-1:0] product;
    /* verilator lint_on UNUSEDSIGNAL */

    lr_mul #(
        .A_W     (AMP_W),
        .B_W     (WEIGHT_W),
        .A_SIGNED(1'b0),
        .B_SIGNED(1'b0),
        .P_W     (PRODUCT_W),
        .BIAS    (1 << (WEIGHT_W - 1))
    ) u_mul (
        .clk (clk),
        .load(1'b1),
        .a   (entry_amp[slot]),
        .b   (env_data[slot*WEIGHT_W+:WEIGHT_W]),
        .p   (product)
    );

    assign amp[slot] = product_slots[slot] ? product[WEIGHT_W+:AMP_W] : '0;
  end

endmodule
