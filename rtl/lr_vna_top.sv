// Top level of the multiplexed readout subsystem with flat ports.
module lr_vna_top
  import lr_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0,
    localparam int unsigned NUM_SLOTS = build_slots(SMALL_BUILD),
    localparam int unsigned LANES = build_lanes(SMALL_BUILD)
) (
    input logic clk,
    input logic rst_n,

    // APB4 target
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic                  pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pslverr,

    // AXI4 manager
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // DAC samples, lane k in bits 16k+15 to 16k
    output logic [LANES*SAMPLE_W-1:0] dac_i,
    output logic [LANES*SAMPLE_W-1:0] dac_q,
    output logic                      dac_valid,

    // ADC samples
    input logic [LANES*SAMPLE_W-1:0] adc_i,
    input logic [LANES*SAMPLE_W-1:0] adc_q,
    input logic [         LANES-1:0] adc_over,
    input logic                      adc_valid,

    // Control
    input  logic                 lo_lock,
    input  logic                 trigger_in,
    output logic                 trigger_out,
    output logic [FB_MASK_W-1:0] fb_mask,
    output logic                 fb_valid,
    output logic                 irq
);

endmodule
