# gatesyn synthesis of lr_vna_top for one build: gatesyn tools/synth.tcl SMALL_BUILD OUT_DIR

set small_build [lindex $argv 0]
set out_dir [file normalize [lindex $argv 1]]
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
    if {[string match "-*" $line]} {
      error "options in $path are not supported here: $line"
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
set macros {}
foreach name [read_list [file join $root rtl lr_macros.f]] {
  lappend macros [file rootname [file tail $name]]
}

# LIBRARIES
# Standard cells come first because the first Liberty file sets the units.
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
set_design_rules -same_polarity
# gatesyn trades all slack that its layout estimate shows for area, and that
# estimate is more hopeful than the static timing of the unplaced netlist that
# make synth reports (ideal clocks, wires estimated from the area, no repair).
# The figure "aim" did not change the netlist at 0.5, 0.6 or 0.7, so the build
# takes a shorter period of its own. Reports still time against the clock of
# the constraints, which is left as it is.
set build_period [expr {[info exists ::env(SYNTH_PERIOD)] ? $::env(SYNTH_PERIOD) : 7.0}]
set_thread_count [expr {[info exists ::env(JOBS)] ? $::env(JOBS) : 8}]
read_rtl -top lr_vna_top -parameter SMALL_BUILD=$small_build {*}$sources
read_sdc -read_dir [file join $root syn] [file join $root syn synthesis.sdc]

synthesize -period $build_period

# REPORTS
report_results > [file join $out_dir results.txt]
report_cell_usage > [file join $out_dir cells.txt]
report_memories > [file join $out_dir memories.txt]
report_checks -path_count 10 > [file join $out_dir timing.txt]
report_estimate -path_count 4 > [file join $out_dir synth_estimate.txt]
report_checks -path_count 100000 -slack_max 0 -format end > [file join $out_dir failing.txt]
report_checks -path_count 100000 -slack_max 1.0 -format end > [file join $out_dir near.txt]
write_netlist [file join $out_dir lr_vna_top.v]
