// Assertions on the write channels of the DMA engine.
module lr_dma_write_checker
  import lr_pkg::*;
#(
    parameter int unsigned DATA_QUEUE = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            aw_load,
    input logic                            queue_ready,
    input logic [$clog2(DATA_QUEUE+1)-1:0] queue_count,
    input logic [           NUM_RINGS-1:0] req_valid,
    input logic [           NUM_RINGS-1:0] req_grant,
    input logic [           NUM_RINGS-1:0] beat_pop,
    input logic [            AXI_ID_W-1:0] m_axi_awid,
    input logic [          AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [           AXI_LEN_W-1:0] m_axi_awlen,
    input logic                            m_axi_awvalid,
    input logic                            m_axi_awready,
    input logic [          AXI_DATA_W-1:0] m_axi_wdata,
    input logic                            m_axi_wlast,
    input logic                            m_axi_wvalid,
    input logic                            m_axi_wready,
    input logic [            AXI_ID_W-1:0] m_axi_bid,
    input logic                            m_axi_bvalid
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

  // RESET
  always_comb begin
    if (!rst_n) begin
      assert (!m_axi_awvalid && !m_axi_wvalid)
      else $error("write valid asserted during reset");
    end
  end

  // HANDSHAKES
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
                   m_axi_awvalid && !m_axi_awready |=>
                   m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awid
  ))
  else $error("write address changed before it was accepted");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
                   m_axi_wvalid && !m_axi_wready |=>
                   m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ))
  else $error("write data changed before it was accepted");

  // BURST RULES
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
                   m_axi_awvalid |-> (m_axi_awlen < AXI_LEN_W'(AXI_MAX_BURST)) &&
                   ({1'b0, m_axi_awaddr[11:0]} + 13'({m_axi_awlen, 3'b000}) < 13'h1000) &&
                   (m_axi_awaddr[2:0] == 3'b000))
  else $error("write burst longer than 16 beats, unaligned or across 4 KB");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
                   m_axi_awvalid |-> (m_axi_awid >= AXI_ID_W'(1)) && (m_axi_awid <= AXI_ID_W'(NUM_RINGS)))
  else $error("write burst with an ID that belongs to no ring");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
                   m_axi_bvalid |-> (m_axi_bid >= AXI_ID_W'(1)) && (m_axi_bid <= AXI_ID_W'(NUM_RINGS)))
  else $error("write response with an ID that belongs to no ring");

  // QUEUES
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) aw_load |-> queue_ready)
  else $error("burst queued without space");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) queue_count <= ($bits(
      queue_count
  ))'(DATA_QUEUE))
  else $error("data queue over its depth");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) $onehot0(
      req_grant
  ) && ((req_grant & ~req_valid) == '0))
  else $error("grant without a request or to several rings");

  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) $onehot0(beat_pop))
  else $error("beats taken from several rings in one cycle");

endmodule

bind lr_dma_write lr_dma_write_checker #(.DATA_QUEUE(DATA_QUEUE)) u_checker (.*);
