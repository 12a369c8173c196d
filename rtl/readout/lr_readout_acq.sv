// Acquisition timing and the weighted window driven into the demodulator, one weight row per cycle.
module lr_readout_acq
  import lr_pkg::*;
#(
    parameter  int unsigned NUM_SLOTS = 16,
    localparam int unsigned ROW_W     = NUM_SLOTS * WEIGHT_W
) (
    input logic clk,
    input logic rst_n,
    input logic halt,

    // Accepted acquisition
    input logic                   start,
    input logic [  NUM_SLOTS-1:0] start_slots,
    input logic [ ENV_ADDR_W-1:0] start_row,
    input logic [ACQ_DELAY_W-1:0] start_delay,
    input logic [  ENV_LEN_W-1:0] start_length,

    input logic ended,  // the discriminator's result

    // Weight memory
    output logic                  weight_read,
    output logic [ENV_ADDR_W-1:0] weight_row,
    input  logic [     ROW_W-1:0] weight_data,

    output logic                 active,
    output logic [NUM_SLOTS-1:0] slots,

    lr_acq_if.source acq
);

  localparam logic [ENV_LEN_W-1:0] MAX_LENGTH = ENV_LEN_W'(ENV_ROWS);

  // WINDOW COUNTERS
  logic [  ENV_LEN_W-1:0] length;
  logic [  ENV_LEN_W-1:0] rows_left;
  logic [  ENV_LEN_W-1:0] window_length;
  logic [ACQ_DELAY_W-1:0] delay_left;

  always_comb begin
    length = start_length;
    if (start_length == '0) begin
      length = ENV_LEN_W'(1);
    end else if (start_length > MAX_LENGTH) begin
      length = MAX_LENGTH;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      active        <= 1'b0;
      slots         <= '0;
      rows_left     <= '0;
      window_length <= '0;
      delay_left    <= '0;
      weight_row    <= '0;
    end else if (start) begin
      active        <= 1'b1;
      slots         <= start_slots;
      rows_left     <= length;
      window_length <= length;
      delay_left    <= start_delay;
      weight_row    <= start_row;
    end else if (active) begin
      if (ended) begin
        active <= 1'b0;
        slots  <= '0;
      end
      if (delay_left != '0) begin
        delay_left <= delay_left - 1'b1;
      end
      if (weight_read) begin
        rows_left  <= rows_left - 1'b1;
        weight_row <= weight_row + 1'b1;
      end
    end
  end

  assign weight_read = active && (delay_left == '0) && (rows_left != '0);

  // WINDOW PIPELINE
  // The row read is one cycle ahead of the window beat.
  logic read_first;
  logic read_last;
  logic row_en;
  logic row_first;
  logic row_last;

  assign read_first = weight_read && (rows_left == window_length);
  assign read_last  = weight_read && (rows_left == ENV_LEN_W'(1));

  always_ff @(posedge clk) begin
    if (!rst_n || halt) begin
      row_en        <= 1'b0;
      row_first     <= 1'b0;
      row_last      <= 1'b0;
      acq.acc_en    <= '0;
      acq.acc_first <= '0;
      acq.dump      <= '0;
    end else begin
      row_en        <= weight_read;
      row_first     <= read_first;
      row_last      <= read_last;
      acq.acc_en    <= row_en ? slots : '0;
      acq.acc_first <= row_first ? slots : '0;
      acq.dump      <= row_last ? '1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      acq.weight[slot] <= weight_data[slot*WEIGHT_W+:WEIGHT_W];
    end
  end

endmodule
