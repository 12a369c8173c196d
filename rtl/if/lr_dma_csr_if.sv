// Ring registers and DMA status between the register file and the DMA engine.
interface lr_dma_csr_if;
  import lr_pkg::*;

  logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0] ring_base;
  logic [NUM_RINGS-1:0][23:0] ring_size;  // bytes, multiple of 8
  logic [NUM_RINGS-1:0][23:0] ring_tail;  // byte offset written by the host
  logic [NUM_RINGS-1:0] ring_init;  // base or size written: head and sequence to zero
  logic [NUM_RINGS-1:0][23:0] ring_head;  // byte offset owned by the block
  logic [NUM_RINGS-1:0] ring_idle;  // no record held or in flight
  logic [15:0] bus_timeout;
  logic [31:0] shot_drops;
  logic bus_fault;

  modport regs(
      output ring_base,
      output ring_size,
      output ring_tail,
      output ring_init,
      output bus_timeout,
      input ring_head,
      input ring_idle,
      input shot_drops,
      input bus_fault
  );
  modport dma(
      input ring_base,
      input ring_size,
      input ring_tail,
      input ring_init,
      input bus_timeout,
      output ring_head,
      output ring_idle,
      output shot_drops,
      output bus_fault
  );
endinterface
