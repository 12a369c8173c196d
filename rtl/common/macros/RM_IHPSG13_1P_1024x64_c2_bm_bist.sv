// Simulation model of the IHP SG13G2 single-port SRAM of 1,024 words of 64 bits.
module RM_IHPSG13_1P_1024x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 9:0] A_ADDR,
    input  logic [63:0] A_DIN,
    /* verilator lint_off UNUSEDSIGNAL */
    // Timing trim, no function in the model
    input  logic        A_DLY,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    /* verilator lint_off UNUSEDSIGNAL */
    // The test port is tied off by the wrapper and only its enable is checked
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 9:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [63:0] memory [1024];
  logic [63:0] merged;

  // Bits with A_BM low keep their stored value
  assign merged = (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);

  // ACCESS
  always_ff @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= merged;
    end
    if (A_MEN && A_REN) begin
      A_DOUT <= A_WEN ? merged : memory[A_ADDR];
    end
  end

  bist_off :
  assert property (@(posedge A_CLK) !A_BIST_EN)
  else $error("test port of the SRAM model enabled");

endmodule
