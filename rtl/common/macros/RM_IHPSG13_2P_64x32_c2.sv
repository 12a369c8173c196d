// Simulation model of the IHP SG13G2 two-port SRAM of 64 words of 32 bits.
module RM_IHPSG13_2P_64x32_c2 (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 5:0] A_ADDR,
    input  logic [31:0] A_DIN,
    /* verilator lint_off UNUSEDSIGNAL */
    // Timing trim, no function in the model
    input  logic        A_DLY,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] A_DOUT,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 5:0] B_ADDR,
    /* verilator lint_off UNUSEDSIGNAL */
    // Writes on port B are not modelled, see the assertion below
    input  logic [31:0] B_DIN,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    // Timing trim, no function in the model
    input  logic        B_DLY,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] B_DOUT
);

  logic [31:0] memory[64];

  // PORT A
  always_ff @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= A_DIN;
    end
    if (A_MEN && A_REN) begin
      A_DOUT <= A_WEN ? A_DIN : memory[A_ADDR];
    end
  end

  // PORT B
  always_ff @(posedge B_CLK) begin
    if (B_MEN && B_REN) begin
      B_DOUT <= memory[B_ADDR];
    end
  end

  // The wrapper writes through port A only, so the model writes there alone
  read_only_port_b :
  assert property (@(posedge B_CLK) !(B_MEN && B_WEN))
  else $error("write on port B of the SRAM model");

endmodule
