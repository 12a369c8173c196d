err/lr_err_side.sv
err/lr_err_mon.sv
