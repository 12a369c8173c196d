// Error events raised outside the point stream.
interface lr_err_event_if;
  import lr_pkg::*;

  logic      [1:0]                 axi_error;  // one per side
  axi_resp_e [1:0]                 axi_resp;
  logic      [1:0][AXI_ADDR_W-1:0] axi_addr;
  logic                            bus_fault;
  logic      [1:0]                 fifo_overflow;
  logic                            cand_overflow;

  modport dma(
      output axi_error,
      output axi_resp,
      output axi_addr,
      output bus_fault,
      output fifo_overflow
  );
  modport detector(output cand_overflow);
  modport monitor(
      input axi_error,
      input axi_resp,
      input axi_addr,
      input bus_fault,
      input fifo_overflow,
      input cand_overflow
  );
endinterface
