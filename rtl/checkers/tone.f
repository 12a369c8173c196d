checkers/lr_tone_gen_checker.sv
