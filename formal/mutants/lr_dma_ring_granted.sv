// One record ring whose burst request is granted only while it is valid, as the write arbiter does.
module lr_dma_ring_granted
  import lr_pkg::*;
#(
    parameter bit DROP_SHOTS = 1'b0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  rec_beat_t                  in_data,
    input  logic      [AXI_ADDR_W-1:0] base,
    input  logic      [          23:0] size,
    input  logic      [          23:0] tail,
    input  logic                       init,
    output logic      [          23:0] head,
    output logic                       idle,
    input  logic                       halt,
    input  logic                       issue_enable,
    input  logic      [          15:0] bus_timeout,
    output logic                       req_valid,
    input  logic                       grant,
    output logic      [AXI_ADDR_W-1:0] req_addr,
    output logic      [           4:0] req_len,
    output logic                       req_pad,
    output logic      [           7:0] req_pad_len,
    output logic                       req_header,
    output logic      [          15:0] req_seq,
    output logic      [AXI_DATA_W-1:0] beat_data,
    input  logic                       beat_pop,
    input  logic                       resp_valid,
    input  axi_resp_e                  resp,
    output logic                       error,
    output axi_resp_e                  error_resp,
    output logic      [AXI_ADDR_W-1:0] error_addr,
    output logic                       timeout,
    output logic                       shot_drop
);

  lr_dma_ring #(
      .BUF_DEPTH  (32),
      .OUTSTANDING(4),
      .DROP_SHOTS (DROP_SHOTS)
  ) u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_ready    (in_ready),
      .in_data     (in_data),
      .base        (base),
      .size        (size),
      .tail        (tail),
      .init        (init),
      .head        (head),
      .idle        (idle),
      .halt        (halt),
      .issue_enable(issue_enable),
      .bus_timeout (bus_timeout),
      .req_valid   (req_valid),
      .req_grant   (grant && req_valid),
      .req_addr    (req_addr),
      .req_len     (req_len),
      .req_pad     (req_pad),
      .req_pad_len (req_pad_len),
      .req_header  (req_header),
      .req_seq     (req_seq),
      .beat_data   (beat_data),
      .beat_pop    (beat_pop),
      .resp_valid  (resp_valid),
      .resp        (resp),
      .error       (error),
      .error_resp  (error_resp),
      .error_addr  (error_addr),
      .timeout     (timeout),
      .shot_drop   (shot_drop)
  );

endmodule
