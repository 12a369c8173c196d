// Single-port RAM wrapper with one cycle of read latency in flops and in SRAM macros.
module lr_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              cs,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;

  // MACRO GEOMETRY
  // Coverage is off for the geometry functions, which only size the macros
  // at elaboration and never run in simulation.
  // verilator coverage_off
  function automatic int unsigned macro_width(int unsigned width);
    if (width <= 8) return 8;
    if (width <= 16) return 16;
    if (width <= 32) return 32;
    return 64;
  endfunction

  function automatic int unsigned macro_depth(int unsigned width, int unsigned depth);
    if (width == 64) begin
      if (depth <= 64) return 64;
      if (depth <= 256) return 256;
      if (depth <= 512) return 512;
      if (depth <= 1024) return 1024;
      return 2048;
    end
    if (depth <= 256) return 256;
    if (depth <= 512) return 512;
    if (depth <= 1024) return 1024;
    return (width == 32) ? 8192 : 4096;
  endfunction
  // verilator coverage_on

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (cs && we) begin
        mem[addr] <= wdata;
      end
      if (cs && !we) begin
        rdata <= mem[addr];
      end
    end

  end else begin : g_macros

    localparam int unsigned MACRO_WIDTH = macro_width(WIDTH);
    localparam int unsigned MACRO_DEPTH = macro_depth(MACRO_WIDTH, DEPTH);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned WIDE_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] word_addr;
    logic [       ROW_W-1:0] row;
    logic [      WIDE_W-1:0] wide_wdata;
    logic [      WIDE_W-1:0] row_rdata  [ROWS];

    always_comb begin
      wide_wdata = '0;
      wide_wdata[WIDTH-1:0] = wdata;
    end

    // ROW DECODE
    // The row of the last read is kept like the macros' own output
    // register, so rdata holds between reads as in the flop branch.
    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] read_row;
      logic [WIDE_W-1:0] padded[2**ROW_W];

      assign row       = addr[ADDR_W-1:MACRO_ADDR_W];
      assign word_addr = addr[MACRO_ADDR_W-1:0];

      always_ff @(posedge clk) begin
        if (cs && !we) begin
          read_row <= row;
        end
      end

      for (genvar r = 0; r < 2 ** ROW_W; r++) begin : g_pad
        if (r < ROWS) begin : g_used
          assign padded[r] = row_rdata[r];
        end else begin : g_empty
          assign padded[r] = '0;
        end
      end

      assign rdata = padded[read_row][WIDTH-1:0];
    end else begin : g_one_row
      assign row = '0;

      always_comb begin
        word_addr = '0;
        word_addr[ADDR_W-1:0] = addr;
      end

      assign rdata = row_rdata[0][WIDTH-1:0];
    end

    // MACRO ARRAY
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic select;

      assign select = cs && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (MACRO_DEPTH == 256 && MACRO_WIDTH == 64) begin : g_256x64
          RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (select),
              .A_WEN      (we),
              .A_REN      (!we),
              .A_ADDR     (word_addr),
              .A_DIN      (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .A_BM       ({MACRO_WIDTH{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 64) begin : g_1024x64
          RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (select),
              .A_WEN      (we),
              .A_REN      (!we),
              .A_ADDR     (word_addr),
              .A_DIN      (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .A_BM       ({MACRO_WIDTH{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else begin : g_unmapped
          $error("lr_ram_sp: no SRAM macro mapped for %0d x %0d", DEPTH, WIDTH);
        end
      end
    end

  end

endmodule
