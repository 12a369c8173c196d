// Envelope or weight memory of 1,024 rows with one 16-bit value per slot, loaded by the host.
module lr_readout_mem
  import lr_pkg::*;
#(
    parameter  int unsigned NUM_SLOTS = 16,
    localparam int unsigned ROW_W     = NUM_SLOTS * WEIGHT_W
) (
    input logic clk,
    input logic rst_n,

    // Host load, one 32-bit word of two slots
    input logic        load,
    input logic [15:0] load_addr,
    input logic [31:0] load_data,

    // Row read, data one cycle after the request
    input  logic                  read,
    input  logic [ENV_ADDR_W-1:0] read_row,
    output logic [     ROW_W-1:0] read_data
);

  localparam int unsigned PAIRS = NUM_SLOTS / 2;
  localparam int unsigned PAIR_W = $clog2(PAIRS);
  localparam int unsigned PAIR_BITS = 2 * WEIGHT_W;

  // WORD ADDRESS
  logic [ENV_ADDR_W-1:0] load_row;
  logic [    PAIR_W-1:0] load_pair;
  logic                  load_in_range;

  assign load_pair     = load_addr[PAIR_W-1:0];
  assign load_row      = load_addr[PAIR_W+:ENV_ADDR_W];
  assign load_in_range = (load_addr >> (PAIR_W + ENV_ADDR_W)) == '0;

  // READ-MODIFY-WRITE
  // The macros are written a whole row at a time, so a host word is merged
  // into the row read in the cycle before. Host writes come at most every
  // second cycle, so a merge never meets the next load. A read for a play or
  // an acquisition wins over a pending merge, which the register file
  // prevents by refusing loads while a pulse job is active.
  logic                  merge;
  logic [ENV_ADDR_W-1:0] merge_row;
  logic [    PAIR_W-1:0] merge_pair;
  logic [ PAIR_BITS-1:0] merge_data;
  logic [     ROW_W-1:0] merged;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge <= 1'b0;
    end else begin
      merge <= load && load_in_range && !read;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      merge_row  <= load_row;
      merge_pair <= load_pair;
      merge_data <= load_data;
    end
  end

  always_comb begin
    merged = read_data;
    merged[merge_pair*PAIR_BITS+:PAIR_BITS] = merge_data;
  end

  // STORAGE
  // Four banks of 256 rows, the depth of the single-port macro that the RAM
  // wrapper maps.
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_ROWS = ENV_ROWS / BANKS;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BANK_ADDR_W = ENV_ADDR_W - BANK_W;

  logic                  ram_select;
  logic                  ram_write;
  logic [ENV_ADDR_W-1:0] ram_addr;
  logic [    BANK_W-1:0] read_bank;
  logic [     ROW_W-1:0] bank_data  [BANKS];

  always_comb begin
    ram_select = 1'b0;
    ram_write  = 1'b0;
    ram_addr   = read_row;
    if (read) begin
      ram_select = 1'b1;
    end else if (merge) begin
      ram_select = 1'b1;
      ram_write  = 1'b1;
      ram_addr   = merge_row;
    end else if (load && load_in_range) begin
      ram_select = 1'b1;
      ram_addr   = load_row;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_select && !ram_write) begin
      read_bank <= ram_addr[ENV_ADDR_W-1-:BANK_W];
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_select;

    assign bank_select = ram_select && (ram_addr[ENV_ADDR_W-1-:BANK_W] == BANK_W'(bank));

    lr_ram_sp #(
        .DEPTH(BANK_ROWS),
        .WIDTH(ROW_W)
    ) u_ram (
        .clk  (clk),
        .cs   (bank_select),
        .we   (ram_write),
        .addr (ram_addr[BANK_ADDR_W-1:0]),
        .wdata(merged),
        .rdata(bank_data[bank])
    );
  end

  assign read_data = bank_data[read_bank];

endmodule
