// Host loads and row reads of a readout memory.
module lr_readout_mem_checker
  import lr_pkg::*;
#(
    parameter  int unsigned NUM_SLOTS   = 16,
    localparam int unsigned ROW_W       = NUM_SLOTS * WEIGHT_W,
    localparam int unsigned PAIRS       = NUM_SLOTS / 2,
    localparam int unsigned PAIR_W      = $clog2(PAIRS),
    localparam int unsigned PAIR_BITS   = 2 * WEIGHT_W,
    localparam int unsigned BANKS       = 4,
    localparam int unsigned BANK_W      = $clog2(BANKS),
    localparam int unsigned BANK_ADDR_W = ENV_ADDR_W - BANK_W
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  load_accept,
    input logic [ENV_ADDR_W-1:0] load_row,
    input logic [    PAIR_W-1:0] load_pair,
    input logic [ PAIR_BITS-1:0] load_data,
    input logic                  read,
    input logic [ENV_ADDR_W-1:0] read_row,
    input logic [     ROW_W-1:0] read_data,
    input logic [     ROW_W-1:0] row_data,     // macro output before forwarding
    input logic                  ram_select,
    input logic                  ram_write,
    input logic [ENV_ADDR_W-1:0] ram_addr,
    input logic [     ROW_W-1:0] ram_wdata,

    // Each bank's own copy of the decode
    input logic [BANKS-1:0]                  bank_select,
    input logic [BANKS-1:0]                  bank_write,
    input logic [BANKS-1:0][BANK_ADDR_W-1:0] bank_addr
);

  // Checks start after the first reset, which may follow a clock edge.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // NEWEST HOST WORD
  // Followed from its acceptance until a write of its row.
  logic                  pending;
  logic [ENV_ADDR_W-1:0] pending_row;
  logic [    PAIR_W-1:0] pending_pair;
  logic [ PAIR_BITS-1:0] pending_data;
  logic                  written;
  logic [     ROW_W-1:0] pair_mask;

  assign written   = pending && ram_select && ram_write && (ram_addr == pending_row);
  assign pair_mask = ROW_W'({PAIR_BITS{1'b1}}) << (pending_pair * PAIR_BITS);

  always @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (load_accept) begin
      pending      <= 1'b1;
      pending_row  <= load_row;
      pending_pair <= load_pair;
      pending_data <= load_data;
    end else if (written) begin
      pending <= 1'b0;
    end
  end

  // EXPECTED READ DATA
  logic                 expect_word;
  logic [   PAIR_W-1:0] expect_pair;
  logic [PAIR_BITS-1:0] expect_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_word <= 1'b0;
    end else if (read && load_accept && (read_row == load_row)) begin
      expect_word <= 1'b1;
      expect_pair <= load_pair;
      expect_data <= load_data;
    end else if (read && pending && (read_row == pending_row)) begin
      expect_word <= 1'b1;
      expect_pair <= pending_pair;
      expect_data <= pending_data;
    end else begin
      expect_word <= 1'b0;
    end
  end

  // LOADS
  one_word_waiting :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) load_accept |-> !pending)
  else $error("host load while the previous word still waits for its row");

  load_written :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) pending && !read && $past(
      !read
  ) |-> written && (ram_wdata[pending_pair*PAIR_BITS+:PAIR_BITS] == pending_data))
  else $error("host word not written to its row by the second cycle without a row read");

  merge_of_fetched_row :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) written |-> $past(
      ram_select && !ram_write
  ) && ($past(
      ram_addr
  ) == ram_addr) && ((ram_wdata & ~pair_mask) == (row_data & ~pair_mask)))
  else $error("host word merged into other data than its row");

  no_stale_read :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) expect_word |->
      read_data[expect_pair*PAIR_BITS+:PAIR_BITS] == expect_data)
  else $error("row read served without the host word that waits for the row");

  // BANK COPIES
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    bank_copy_as_decoded :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
        bank_select[bank] == (ram_select && (ram_addr[ENV_ADDR_W-1-:BANK_W] == BANK_W'(bank)))
        && bank_write[bank] == ram_write && bank_addr[bank] == ram_addr[BANK_ADDR_W-1:0])
    else $error("bank %0d decodes another access than the memory's port", bank);
  end

endmodule

bind lr_readout_mem lr_readout_mem_checker #(
    .NUM_SLOTS(NUM_SLOTS)
) u_lr_readout_mem_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .load_accept(load_accept),
    .load_row   (load_row),
    .load_pair  (load_pair),
    .load_data  (load_data),
    .read       (read),
    .read_row   (read_row),
    .read_data  (read_data),
    .row_data   (row_data),
    .ram_select (ram_select),
    .ram_write  (ram_write),
    .ram_addr   (ram_addr),
    .ram_wdata  (merged),
    .bank_select({g_bank[3].select, g_bank[2].select, g_bank[1].select, g_bank[0].select}),
    .bank_write ({g_bank[3].write, g_bank[2].write, g_bank[1].write, g_bank[0].write}),
    .bank_addr  ({g_bank[3].address, g_bank[2].address, g_bank[1].address, g_bank[0].address})
);
