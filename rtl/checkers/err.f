checkers/lr_err_side_checker.sv
checkers/lr_err_mon_checker.sv
