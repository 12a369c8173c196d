checkers/lr_circle_fit_checker.sv
