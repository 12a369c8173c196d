checkers/lr_normalizer_checker.sv
