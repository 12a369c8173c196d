// Assertions on the reference read channel and prefetch FIFO.
module lr_dma_read_checker
  import lr_pkg::*;
#(
    parameter  int unsigned PREFETCH    = 32,
    parameter  int unsigned OUTSTANDING = 8,
    localparam int unsigned BEATS_W     = $clog2(PREFETCH + AXI_MAX_BURST + 1),
    localparam int unsigned COUNT_W     = $clog2(PREFETCH + 1),
    localparam int unsigned SUM_W       = BEATS_W + 1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    halt,
    input logic                                    beat_in,
    input logic                                    beat_bad,
    input logic                                    burst_addr_valid,
    input logic                                    prefetch_ready,
    input logic        [              BEATS_W-1:0] outstanding,
    input logic        [              BEATS_W-1:0] discard,
    input logic        [              COUNT_W-1:0] fifo_count,
    input logic        [$clog2(OUTSTANDING+1)-1:0] addr_count,
    input logic                                    entry_valid,
    input logic                                    entry_ready,
    input point_word_t                             entry,
    input logic        [           AXI_ADDR_W-1:0] m_axi_araddr,
    input logic        [            AXI_LEN_W-1:0] m_axi_arlen,
    input logic                                    m_axi_arvalid,
    input logic                                    m_axi_arready
);

  // Checks start after the first reset, which may follow a clock edge.
  // The initial value is for simulation only.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always_comb begin
    if (!rst_n) begin
      assert (!m_axi_arvalid)
      else $error("read valid asserted during reset");
    end
  end

  // HANDSHAKES
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
                   m_axi_arvalid && !m_axi_arready |=>
                   m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ))
  else $error("read address changed before it was accepted");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || halt)
                   entry_valid && !entry_ready && !halt |=> halt || (entry_valid && $stable(
      entry
  )))
  else $error("reference entry changed before it was taken");

  // BURST RULES
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
                   m_axi_arvalid |-> (m_axi_arlen < AXI_LEN_W'(AXI_MAX_BURST)) &&
                   ({1'b0, m_axi_araddr[11:0]} + 13'({m_axi_arlen, 3'b000}) < 13'h1000) &&
                   (m_axi_araddr[2:0] == 3'b000))
  else $error("read burst longer than 16 beats, unaligned or across 4 KB");

  // CREDIT
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
                   beat_in && (discard == '0) && !beat_bad |-> prefetch_ready)
  else $error("read data arrived without reserved space");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
                   SUM_W'(fifo_count) + SUM_W'(outstanding) <= SUM_W'(PREFETCH) + SUM_W'(discard))
  else $error("more beats in flight than prefetch space");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) beat_in |-> burst_addr_valid && (outstanding != '0))
  else $error("read data without an outstanding burst");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) discard <= outstanding)
  else $error("more beats to discard than outstanding");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) addr_count <= ($bits(
      addr_count
  ))'(OUTSTANDING))
  else $error("too many read bursts outstanding");

endmodule

bind lr_dma_read lr_dma_read_checker #(
    .PREFETCH   (PREFETCH),
    .OUTSTANDING(OUTSTANDING)
) u_checker (.*);
