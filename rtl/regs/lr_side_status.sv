// Run, end and abort status of one job side as seen by the host.
module lr_side_status
  import lr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          start,
    input logic                          active,
    input logic         [     TAG_W-1:0] tag,
    input logic                          irq_on_done,
    input logic                          done,
    input done_status_e                  status,
    input logic                          axi_error,
    input axi_resp_e                     axi_resp,
    input logic         [AXI_ADDR_W-1:0] axi_addr,

    output logic [31:0] run_word,
    output logic [31:0] abort_word,
    output logic [31:0] fail_addr,
    output logic        done_event,
    output logic        abnormal_event
);

  logic         [TAG_W-1:0] last_tag;
  done_status_e             last_status;
  done_status_e             abort_status;
  axi_resp_e                abort_resp;
  logic         [TAG_W-1:0] abort_tag;
  logic                     abort_valid;
  logic                     job_axi_seen;
  axi_resp_e                job_axi_resp;

  assign done_event     = done && active && irq_on_done;
  assign abnormal_event = done && active && (status != DONE_OK);

  assign run_word       = {4'b0, last_status, last_tag, 7'b0, active, active ? tag : TAG_W'(0)};
  assign abort_word     = {15'b0, abort_valid, abort_tag, 2'b0, abort_resp, abort_status};

  // FIRST FAILED TRANSACTION OF THE JOB
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_axi_seen <= 1'b0;
      job_axi_resp <= AXI_OKAY;
      fail_addr    <= '0;
    end else if (axi_error && active && !job_axi_seen) begin
      job_axi_seen <= 1'b1;
      job_axi_resp <= axi_resp;
      fail_addr    <= axi_addr;
    end else if (start) begin
      job_axi_seen <= 1'b0;
      job_axi_resp <= AXI_OKAY;
    end
  end

  // JOB END
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_tag     <= '0;
      last_status  <= DONE_OK;
      abort_status <= DONE_OK;
      abort_resp   <= AXI_OKAY;
      abort_tag    <= '0;
      abort_valid  <= 1'b0;
    end else if (done && active) begin
      last_tag    <= tag;
      last_status <= status;
      if (status != DONE_OK) begin
        abort_status <= status;
        abort_resp   <= job_axi_seen ? job_axi_resp : AXI_OKAY;
        abort_tag    <= tag;
        abort_valid  <= 1'b1;
      end
    end
  end

endmodule
