// APB4 protocol rules at the register file port.
module lr_regs_checker
  import lr_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  irq,
    input logic [           5:0] request_word
);

  // Checks start after the first reset, because a clock edge may come before
  // it in simulation and the state is random until then.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Properties that compare two cycles also sample rst_n, so that no attempt
  // compares a cycle before a reset with one after it. The disable covers only
  // the cycles with rst_n low, and a reset may be a single cycle.

  // REQUESTER RULES
  enable_needs_select :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) penable |-> psel)
  else $error("apb penable without psel");

  setup_then_access :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rst_n && psel && !penable |=> psel && penable)
  else $error("apb setup phase not followed by an access phase");

  request_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rst_n && psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("apb request changed between setup and access");

  // COMPLETER RULES
  // Sampled on both sides, so a reset released at a clock edge cannot race
  ready_follows_reset :
  assert property (@(posedge clk) pready == rst_n)
  else $error("apb ready differs from reset: access in reset or wait state");

  error_only_in_access :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) pslverr |-> psel && penable && pready)
  else $error("apb pslverr outside an access phase");

  // The decode taken in the setup cycle is the one the access answers
  decode_from_setup :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) psel && penable |-> request_word == paddr[7:2])
  else $error("apb access decoded from another address than its setup cycle");

  irq_known :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !$isunknown(irq))
  else $error("irq unknown");

endmodule

bind lr_regs lr_regs_checker u_lr_regs_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pstrb       (pstrb),
    .pready      (pready),
    .pslverr     (pslverr),
    .irq         (irq),
    .request_word(request_word)
);
