// Flat-port wrapper around the record merger for its unit test.
module tb_lr_rec_mux
  import lr_pkg::*;
#(
    parameter int unsigned INPUTS = 3
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         flush,
    input  logic [           INPUTS-1:0] in_valid,
    output logic [           INPUTS-1:0] in_ready,
    input  logic [INPUTS*AXI_DATA_W-1:0] in_data,
    input  logic [           INPUTS-1:0] in_last,
    output logic                         out_valid,
    input  logic                         out_ready,
    output logic [       AXI_DATA_W-1:0] out_data,
    output logic                         out_last
);

  lr_stream_if #(.T(rec_beat_t)) out ();
  rec_beat_t beats[INPUTS];

  for (genvar index = 0; index < INPUTS; index++) begin : g_in
    assign beats[index] = '{data: in_data[index*AXI_DATA_W+:AXI_DATA_W], last: in_last[index]};
  end

  assign out.ready = out_ready;
  assign out_valid = out.valid;
  assign out_data  = out.data.data;
  assign out_last  = out.data.last;

  lr_rec_mux #(
      .INPUTS(INPUTS)
  ) u_mux (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data (beats),
      .out     (out.source)
  );

endmodule
