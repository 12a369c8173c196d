dma/lr_dma_ring.sv
dma/lr_dma_write.sv
dma/lr_dma_read.sv
dma/lr_dma.sv
