// Write address, data and response channels shared by the record rings.
module lr_dma_write
  import lr_pkg::*;
#(
    parameter  int unsigned DATA_QUEUE = 4,
    localparam int unsigned LEN_W      = $clog2(AXI_MAX_BURST + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic issue_enable,

    // Ring requests
    input  logic [NUM_RINGS-1:0]                 req_valid,
    output logic [NUM_RINGS-1:0]                 req_grant,
    input  logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0] req_addr,
    input  logic [NUM_RINGS-1:0][     LEN_W-1:0] req_len,
    input  logic [NUM_RINGS-1:0]                 req_pad,
    input  logic [NUM_RINGS-1:0][           7:0] req_pad_len,
    input  logic [NUM_RINGS-1:0]                 req_header,
    input  logic [NUM_RINGS-1:0][          15:0] req_seq,

    input  logic [NUM_RINGS-1:0][AXI_DATA_W-1:0] beat_data,
    output logic [NUM_RINGS-1:0]                 beat_pop,

    output logic      [NUM_RINGS-1:0] resp_valid,
    output axi_resp_e                 resp,

    // AXI write channels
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
    output logic                  m_axi_bready
);

  localparam int unsigned RING_W = $clog2(NUM_RINGS);

  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic [LEN_W-1:0]  len;
    logic              pad;
    logic [7:0]        pad_len;
    logic              header;
    logic [15:0]       seq;
  } wburst_t;

  // PADDED REQUESTS
  // Requests are copied into power-of-two arrays so that every ring index
  // selects a defined entry.
  localparam int unsigned PADDED = 1 << RING_W;

  logic [PADDED-1:0]                 valid_of;
  logic [PADDED-1:0][AXI_ADDR_W-1:0] addr_of;
  logic [PADDED-1:0][     LEN_W-1:0] len_of;
  logic [PADDED-1:0]                 pad_of;
  logic [PADDED-1:0][           7:0] pad_len_of;
  logic [PADDED-1:0]                 header_of;
  logic [PADDED-1:0][          15:0] seq_of;
  logic [PADDED-1:0][AXI_DATA_W-1:0] data_of;

  always_comb begin
    valid_of   = '0;
    addr_of    = '0;
    len_of     = '0;
    pad_of     = '0;
    pad_len_of = '0;
    header_of  = '0;
    seq_of     = '0;
    data_of    = '0;
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      valid_of[ring]   = req_valid[ring];
      addr_of[ring]    = req_addr[ring];
      len_of[ring]     = req_len[ring];
      pad_of[ring]     = req_pad[ring];
      pad_len_of[ring] = req_pad_len[ring];
      header_of[ring]  = req_header[ring];
      seq_of[ring]     = req_seq[ring];
      data_of[ring]    = beat_data[ring];
    end
  end

  // ADDRESS ARBITRATION
  logic [RING_W-1:0] last_grant;
  logic [RING_W-1:0] pick;
  logic              pick_valid;
  logic              aw_load;
  logic              aw_valid_q;
  logic              queue_ready;

  // Round robin starting after the last ring served
  always_comb begin
    pick = last_grant;
    pick_valid = 1'b0;
    for (int step = NUM_RINGS; step >= 1; step--) begin
      int unsigned candidate;
      candidate = int'(last_grant) + step;
      if (candidate >= NUM_RINGS) begin
        candidate -= NUM_RINGS;
      end
      if (valid_of[RING_W'(candidate)]) begin
        pick = RING_W'(candidate);
        pick_valid = 1'b1;
      end
    end
  end

  assign aw_load = pick_valid && !aw_valid_q && queue_ready && issue_enable;

  always_comb begin
    req_grant = '0;
    req_grant[pick] = aw_load;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_q   <= 1'b0;
      last_grant   <= '0;
      m_axi_awid   <= '0;
      m_axi_awaddr <= '0;
      m_axi_awlen  <= '0;
    end else begin
      if (aw_load) begin
        aw_valid_q   <= 1'b1;
        last_grant   <= pick;
        m_axi_awid   <= AXI_ID_W'(pick) + 1'b1;
        m_axi_awaddr <= addr_of[pick];
        m_axi_awlen  <= AXI_LEN_W'(len_of[pick] - 1'b1);
      end else if (m_axi_awready) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_awvalid = aw_valid_q && rst_n;
  assign m_axi_awsize  = 3'd3;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;

  // DATA QUEUE
  // The data of a burst may go out before its address is accepted, because a
  // subordinate is allowed to wait for write data before taking the address.
  wburst_t queue_in;
  wburst_t queue_out;
  logic    queue_valid;
  logic    queue_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(DATA_QUEUE+1)-1:0] queue_count;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  assign queue_in.ring    = pick;
  assign queue_in.len     = len_of[pick];
  assign queue_in.pad     = pad_of[pick];
  assign queue_in.pad_len = pad_len_of[pick];
  assign queue_in.header  = header_of[pick];
  assign queue_in.seq     = seq_of[pick];

  lr_fifo #(
      .WIDTH($bits(wburst_t)),
      .DEPTH(DATA_QUEUE)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (aw_load),
      .in_ready (queue_ready),
      .in_data  (queue_in),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_out),
      .count    (queue_count)
  );

  // DATA BEATS
  logic        [LEN_W-1:0] beat;
  logic                    w_load;
  logic                    w_valid_q;
  logic                    beat_last;
  rec_header_t             stamped;
  rec_header_t             pad_header;

  assign w_load    = queue_valid && (!w_valid_q || m_axi_wready);
  assign beat_last = (beat == queue_out.len - 1'b1);
  assign queue_pop = w_load && beat_last;

  always_comb begin
    stamped           = data_of[queue_out.ring];
    stamped.seq       = queue_out.seq;
    pad_header        = '0;
    pad_header.length = queue_out.pad_len;
  end

  always_comb begin
    beat_pop = '0;
    beat_pop[queue_out.ring] = w_load && !queue_out.pad;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat        <= '0;
      w_valid_q   <= 1'b0;
      m_axi_wdata <= '0;
      m_axi_wlast <= 1'b0;
    end else begin
      if (w_load) begin
        w_valid_q   <= 1'b1;
        m_axi_wlast <= beat_last;
        beat        <= beat_last ? '0 : beat + 1'b1;
        if (queue_out.pad) begin
          m_axi_wdata <= pad_header;
        end else if (queue_out.header && (beat == '0)) begin
          m_axi_wdata <= stamped;
        end else begin
          m_axi_wdata <= data_of[queue_out.ring];
        end
      end else if (m_axi_wready) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_wvalid = w_valid_q && rst_n;
  assign m_axi_wstrb  = '1;

  // RESPONSES
  assign m_axi_bready = rst_n;
  assign resp         = axi_resp_e'(m_axi_bresp);

  always_comb begin
    resp_valid = '0;
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      resp_valid[ring] = m_axi_bvalid && rst_n && (m_axi_bid == AXI_ID_W'(ring + 1));
    end
  end

endmodule
