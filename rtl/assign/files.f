common/lr_mul.sv
assign/lr_assign_pkg.sv
assign/lr_assign_sort.sv
assign/lr_assign_window.sv
assign/lr_assign_commit.sv
assign/lr_bin_assign.sv
