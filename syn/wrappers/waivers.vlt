`verilator_config

// A unit alone leaves constants of the shared packages unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/lr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/dip/lr_dip_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/assign/lr_assign_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/fit/lr_fit_pkg.sv"

// A wrapper leaves the interface signals outside its unit's modports open
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"

// The job port abort matches a C library name, which only renames it in the
// lint model
lint_off -rule SYMRSVDWORD -file "*rtl/err/lr_err_side.sv" -match "*abort*"

// The flow gives every wrapper a slot count, which the top's glue does not use
lint_off -rule UNUSEDPARAM -file "*syn/wrappers/lr_top_glue_wrap.sv" -match "*NUM_SLOTS*"
