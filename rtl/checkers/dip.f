checkers/lr_deriv_filter_checker.sv
checkers/lr_deriv_stitch_checker.sv
checkers/lr_dip_detect_checker.sv
checkers/lr_dip_cand_out_checker.sv
checkers/lr_cand_record_checker.sv
