checkers/lr_sweep_seq_checker.sv
