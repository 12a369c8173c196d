# gatesyn synthesis of one unit's wrapper for layout:
# gatesyn tools/synth_unit.tcl TOP OUT_DIR PARAMETERS WRAPPER
# PARAMETERS is a list of NAME=VALUE words for the wrapper.

lassign $argv top out_dir parameters wrapper
set out_dir [file normalize $out_dir]
set root [file normalize [file join [file dirname [info script]] ..]]
set platform [file join $::env(FLOW_HOME) platforms ihp-sg13g2]
set sram [file join $::env(PDK_ROOT) ihp-sg13g2 libs.ref sg13g2_sram]
file mkdir $out_dir

proc read_list {path} {
  set names {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    lappend names $line
  }
  close $handle
  return $names
}

set sources {}
foreach name [read_list [file join $root rtl lr_vna.f]] {
  lappend sources [file join $root rtl $name]
}
lappend sources [file normalize $wrapper]
set macros {}
foreach name [read_list [file join $root rtl lr_macros.f]] {
  lappend macros [file rootname [file tail $name]]
}
set top_parameters {}
foreach word $parameters {
  lappend top_parameters -parameter $word
}

# LIBRARIES
read_liberty [file join $platform lib sg13g2_stdcell_slow_1p08V_125C.lib]
foreach macro $macros {
  read_liberty [file join $sram lib ${macro}_slow_1p08V_125C.lib]
}
read_lef -tech [file join $platform lef sg13g2_tech.lef]
read_lef -library [file join $platform lef sg13g2_stdcell.lef]
foreach macro $macros {
  read_lef -library [file join $sram lef ${macro}.lef]
}
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

# DESIGN
# The same build period as the whole design (synth.tcl), and registers keep
# their polarity so that the equivalence check pairs them.
set_design_rules -same_polarity
set_reset_inputs rst_n
set build_period [expr {[info exists ::env(SYNTH_PERIOD)] ? $::env(SYNTH_PERIOD) : 7.0}]
set_thread_count [expr {[info exists ::env(JOBS)] ? $::env(JOBS) : 4}]
read_rtl -top $top {*}$top_parameters {*}$sources
read_sdc -read_dir [file join $root syn] [file join $root syn synthesis.sdc]

synthesize -period $build_period -stages [file join $out_dir stages]

# REPORTS
report_results > [file join $out_dir results.txt]
report_cell_usage > [file join $out_dir cells.txt]
report_memories > [file join $out_dir memories.txt]
report_checks -path_count 10 > [file join $out_dir timing.txt]
write_netlist [file join $out_dir $top.v]
