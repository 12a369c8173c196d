// Instruction memory of the feedback sequencer, loaded by the host in word pairs.
module lr_fb_program
  import lr_pkg::*;
#(
    localparam int unsigned ADDR_W = $clog2(PROG_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Host loads
    input logic        host_mem_wr,
    input logic [ 1:0] host_mem_sel,
    input logic [15:0] host_mem_addr,
    input logic [31:0] host_mem_wdata,

    // Fetch
    input  logic               fetch,
    input  logic [ ADDR_W-1:0] fetch_addr,
    output logic [INSTR_W-1:0] instr
);

  localparam logic [1:0] MEM_PROGRAM = 2'd2;
  localparam int unsigned WORD_ADDR_W = ADDR_W + 1;

  // HOST WORDS
  // The low word waits here for its high word, so an instruction is
  // written whole in one RAM cycle.
  logic              program_write;
  logic              in_range;
  logic              high_word;
  logic              write_instr;
  logic [      31:0] low_word;
  logic [ADDR_W-1:0] write_addr;

  assign program_write = host_mem_wr && (host_mem_sel == MEM_PROGRAM);
  assign in_range      = (host_mem_addr[15:WORD_ADDR_W] == '0);
  assign high_word     = host_mem_addr[0];
  assign write_instr   = program_write && in_range && high_word;
  assign write_addr    = host_mem_addr[WORD_ADDR_W-1:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_word <= '0;
    end else if (program_write && in_range && !high_word) begin
      low_word <= host_mem_wdata;
    end
  end

  // MEMORY
  lr_ram_sp #(
      .DEPTH(PROG_DEPTH),
      .WIDTH(INSTR_W)
  ) u_ram (
      .clk  (clk),
      .cs   (write_instr || fetch),
      .we   (write_instr),
      .addr (write_instr ? write_addr : fetch_addr),
      .wdata({host_mem_wdata, low_word}),
      .rdata(instr)
  );

endmodule
