`verilator_config

// The rounding carry is a chain of single bits, each formed from the one
// below it. Verilator orders the vector as a whole and sees a loop where the
// bits have none.
lint_off -rule UNOPTFLAT -file "*/rtl/norm/lr_norm_fixed.sv" -match "*carry*"
