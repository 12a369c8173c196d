checkers/lr_fit_datapath_checker.sv
checkers/lr_circle_fit_checker.sv
