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
  logic                  load_accept;

  assign load_pair     = load_addr[PAIR_W-1:0];
  assign load_row      = load_addr[PAIR_W+:ENV_ADDR_W];
  assign load_in_range = (load_addr >> (PAIR_W + ENV_ADDR_W)) == '0;
  assign load_accept   = load && load_in_range;

  // READ-MODIFY-WRITE
  // The macros are written a whole row at a time, so a host word waits in
  // the loader until its row has been fetched and written back merged. A row
  // read for a play or an acquisition always takes the port, because its
  // latency is fixed, and the loader then fetches or writes in the next
  // cycles without a read. Host writes come at most every second cycle and
  // the register file refuses them while a pulse job is active, so one
  // waiting word is enough.
  logic                  waiting;
  logic                  fetched;  // macro output holds the waiting row
  logic                  fetch;
  logic                  merge;
  logic [ENV_ADDR_W-1:0] waiting_row;
  logic [    PAIR_W-1:0] waiting_pair;
  logic [ PAIR_BITS-1:0] waiting_data;
  logic [     ROW_W-1:0] row_data;
  logic [     ROW_W-1:0] merged;

  assign merge = waiting && fetched && !read;
  assign fetch = !read && !merge && (waiting || load_accept);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 1'b0;
      fetched <= 1'b0;
    end else begin
      // A word that arrives while another waits replaces it, so a fetch of
      // the older row must not be merged with it.
      fetched <= fetch && !(waiting && load_accept);
      if (load_accept) begin
        waiting <= 1'b1;
      end else if (merge) begin
        waiting <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_accept) begin
      waiting_row  <= load_row;
      waiting_pair <= load_pair;
      waiting_data <= load_data;
    end
  end

  always_comb begin
    merged = row_data;
    merged[waiting_pair*PAIR_BITS+:PAIR_BITS] = waiting_data;
  end

  // FORWARDING
  // A read of a row whose host word has not been written yet takes the word
  // from the loader, the newest one if a word arrives in the read's own
  // cycle. The pair select is registered, so only a 2:1 mux follows the
  // macros.
  logic                 hit_waiting;
  logic                 hit_load;
  logic [   PAIR_W-1:0] hit_pair;
  logic [PAIR_BITS-1:0] hit_data;
  logic [    PAIRS-1:0] forward_pairs;
  logic [PAIR_BITS-1:0] forward_data;

  assign hit_waiting = waiting && (read_row == waiting_row);
  assign hit_load    = load_accept && (read_row == load_row);
  assign hit_pair    = hit_load ? load_pair : waiting_pair;
  assign hit_data    = hit_load ? load_data : waiting_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_pairs <= '0;
    end else begin
      forward_pairs <= '0;
      if (read && (hit_waiting || hit_load)) begin
        forward_pairs[hit_pair] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    forward_data <= hit_data;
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
      ram_addr   = waiting_row;
    end else if (fetch) begin
      ram_select = 1'b1;
      ram_addr   = waiting ? waiting_row : load_row;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_select && !ram_write) begin
      read_bank <= ram_addr[ENV_ADDR_W-1-:BANK_W];
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    // Each bank decodes its own address, select and write from the inputs,
    // and dont_touch keeps the copies apart in synthesis. One shared net
    // would drive the pins of every macro at the end of the late path from
    // the play start, and synthesis leaves its buffers to the layout.
    (* dont_touch = "true" *) logic select;
    (* dont_touch = "true" *) logic write;
    (* dont_touch = "true" *) logic [BANK_ADDR_W-1:0] address;
    logic access;
    logic [ENV_ADDR_W-1:0] row;

    always_comb begin
      access = 1'b0;
      write  = 1'b0;
      row    = read_row;
      if (read) begin
        access = 1'b1;
      end else if (merge) begin
        access = 1'b1;
        write  = 1'b1;
        row    = waiting_row;
      end else if (fetch) begin
        access = 1'b1;
        row    = waiting ? waiting_row : load_row;
      end
    end

    assign select  = access && (row[ENV_ADDR_W-1-:BANK_W] == BANK_W'(bank));
    assign address = row[BANK_ADDR_W-1:0];

    lr_ram_sp #(
        .DEPTH(BANK_ROWS),
        .WIDTH(ROW_W)
    ) u_ram (
        .clk  (clk),
        .cs   (select),
        .we   (write),
        .addr (address),
        .wdata(merged),
        .rdata(bank_data[bank])
    );
  end

  assign row_data = bank_data[read_bank];

  always_comb begin
    read_data = row_data;
    for (int pair = 0; pair < PAIRS; pair++) begin
      if (forward_pairs[pair]) begin
        read_data[pair*PAIR_BITS+:PAIR_BITS] = forward_data;
      end
    end
  end

endmodule
