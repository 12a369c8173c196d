checkers/lr_dma_ring_checker.sv
checkers/lr_dma_write_checker.sv
checkers/lr_dma_read_checker.sv
checkers/lr_trace_pack_checker.sv
checkers/lr_rec_mux_checker.sv
