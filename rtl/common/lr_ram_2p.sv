// One-read one-write RAM wrapper with one cycle of read latency in flops and in SRAM macros.
module lr_ram_2p #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  localparam int unsigned FLOP_MAX_BITS = 4096;

  // MACRO GEOMETRY
  // Coverage is off for the geometry functions, which only size the macros
  // at elaboration and never run in simulation.
  // verilator coverage_off
  function automatic int unsigned macro_width(int unsigned width);
    if (width <= 8) return 8;
    if (width <= 16) return 16;
    return 32;
  endfunction

  function automatic int unsigned macro_depth(int unsigned width, int unsigned depth);
    if (width == 32 && depth <= 64) return 64;
    if (depth <= 256) return 256;
    if (depth <= 512 || width == 8) return 512;
    return 1024;
  endfunction
  // verilator coverage_on

  // A read of the address written in the same cycle is undefined in the
  // macros, so the checker forbids it rather than modelling either result.
  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= mem[rd_addr];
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

    logic [MACRO_ADDR_W-1:0] wr_word;
    logic [MACRO_ADDR_W-1:0] rd_word;
    logic [       ROW_W-1:0] wr_row;
    logic [       ROW_W-1:0] rd_row;
    logic [      WIDE_W-1:0] wide_wr_data;
    logic [      WIDE_W-1:0] row_rd_data  [ROWS];

    always_comb begin
      wide_wr_data = '0;
      wide_wr_data[WIDTH-1:0] = wr_data;
    end

    // ROW DECODE
    // The row of the last read is kept like the macros' own output
    // register, so rd_data holds between reads as in the flop branch.
    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] read_row;
      logic [WIDE_W-1:0] padded[2**ROW_W];

      assign wr_row  = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign wr_word = wr_addr[MACRO_ADDR_W-1:0];
      assign rd_row  = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      assign rd_word = rd_addr[MACRO_ADDR_W-1:0];

      always_ff @(posedge clk) begin
        if (rd_en) begin
          read_row <= rd_row;
        end
      end

      for (genvar r = 0; r < 2 ** ROW_W; r++) begin : g_pad
        if (r < ROWS) begin : g_used
          assign padded[r] = row_rd_data[r];
        end else begin : g_empty
          assign padded[r] = '0;
        end
      end

      assign rd_data = padded[read_row][WIDTH-1:0];
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;

      always_comb begin
        wr_word = '0;
        wr_word[ADDR_W-1:0] = wr_addr;
      end

      always_comb begin
        rd_word = '0;
        rd_word[ADDR_W-1:0] = rd_addr;
      end

      assign rd_data = row_rd_data[0][WIDTH-1:0];
    end

    // MACRO ARRAY
    // Port A only writes and port B only reads.
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic wr_select;
      logic rd_select;

      assign wr_select = wr_en && (wr_row == ROW_W'(r));
      assign rd_select = rd_en && (rd_row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (MACRO_DEPTH == 64 && MACRO_WIDTH == 32) begin : g_64x32
          RM_IHPSG13_2P_64x32_c2 u_macro (
              .A_CLK (clk),
              .A_MEN (wr_select),
              .A_WEN (1'b1),
              .A_REN (1'b0),
              .A_ADDR(wr_word),
              .A_DIN (wide_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .A_DLY (1'b1),
              // Port A only writes, so its read output is left open
              /* verilator lint_off PINCONNECTEMPTY */
              .A_DOUT(),
              /* verilator lint_on PINCONNECTEMPTY */
              .B_CLK (clk),
              .B_MEN (rd_select),
              .B_WEN (1'b0),
              .B_REN (1'b1),
              .B_ADDR(rd_word),
              .B_DIN ('0),
              .B_DLY (1'b1),
              .B_DOUT(row_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_unmapped
          $error("lr_ram_2p: no SRAM macro mapped for %0d x %0d", DEPTH, WIDTH);
        end
      end
    end

  end

endmodule
