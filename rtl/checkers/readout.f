checkers/lr_readout_checker.sv
checkers/lr_readout_mem_checker.sv
