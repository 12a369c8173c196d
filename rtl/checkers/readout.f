checkers/lr_readout_checker.sv
