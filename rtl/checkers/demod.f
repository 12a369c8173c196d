checkers/lr_demod_checker.sv
