dip/lr_dip_pkg.sv
dip/lr_dip_divider.sv
dip/lr_dip_queue.sv
dip/lr_deriv_stitch.sv
dip/lr_deriv_filter.sv
dip/lr_dip_cand_out.sv
dip/lr_dip_detect.sv
dip/lr_cand_record.sv
