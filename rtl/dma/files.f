dma/lr_dma_ring.sv
dma/lr_dma_write.sv
dma/lr_dma_read.sv
dma/lr_dma.sv
dma/lr_trace_pack.sv
dma/lr_rec_mux.sv
