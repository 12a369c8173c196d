# Lurio-VNA top level, one 96 MHz clock. Times in ns, loads in pF.

set clock_period 10.417
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port
set_clock_uncertainty 0.15 [get_clocks clk]

# PORT REFERENCE
# At the top the units share one balanced clock tree, so a neighbouring unit's
# registers see the clock when this unit's own registers do. Port delays
# therefore count from the clock's arrival at one of the unit's flops, which
# is the clock port itself until the clock tree is built. Without a flop in
# the netlist (synthesis from RTL) they count from the clock port.
set reference {}
foreach flop [all_registers -edge_triggered -cells] {
  if {[string match sg13g2_df* [get_property $flop ref_name]]} {
    set reference [list -reference_pin [get_pins -of_objects $flop -filter "name == CLK"]]
    break
  }
}

# UNIT BOUNDARIES
# A signal between two units arrives at the boundary at a set fraction of the
# period. The driver's output delay is the rest of the period and the
# receiver's input delay is that fraction, so both sides together never take
# more than one period, also along a chain through a unit that passes the
# signal on. By default the boundary lies at half the period.
set data_inputs [delete_from_list [all_inputs] $clock_port]
set_input_delay -max [expr {0.5 * $clock_period}] -clock clk {*}$reference $data_inputs
set_input_delay -min 0.4 -clock clk {*}$reference $data_inputs
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs

# The negative minimum stands for a 0.3 ns hold time at the receiving flop.
set_output_delay -max [expr {0.5 * $clock_period}] -clock clk {*}$reference [all_outputs]
set_output_delay -min -0.3 -clock clk {*}$reference [all_outputs]
set_load 0.02 [all_outputs]

# CHIP PORTS
# The reset, the host bus, the AXI manager, the converters and the control
# pins keep 0.3 of the period for the logic outside the block.
set chip_inputs [get_ports -quiet {
  rst_n psel penable pwrite paddr pwdata pstrb pprot
  m_axi_awready m_axi_wready m_axi_bid m_axi_bresp m_axi_bvalid m_axi_arready
  m_axi_rid m_axi_rdata m_axi_rresp m_axi_rlast m_axi_rvalid
  adc_i adc_q adc_over adc_valid lo_lock trigger_in
}]
set chip_outputs [get_ports -quiet {
  pready prdata pslverr irq
  m_axi_awid m_axi_awaddr m_axi_awlen m_axi_awsize m_axi_awburst m_axi_awlock
  m_axi_awcache m_axi_awprot m_axi_awvalid m_axi_wdata m_axi_wstrb m_axi_wlast
  m_axi_wvalid m_axi_bready m_axi_arid m_axi_araddr m_axi_arlen m_axi_arsize
  m_axi_arburst m_axi_arlock m_axi_arcache m_axi_arprot m_axi_arvalid m_axi_rready
  dac_i dac_q dac_valid trigger_out fb_mask fb_valid
}]
if {[llength $chip_inputs]} {
  set_input_delay -max [expr {0.3 * $clock_period}] -clock clk {*}$reference $chip_inputs
}
if {[llength $chip_outputs]} {
  set_output_delay -max [expr {0.3 * $clock_period}] -clock clk {*}$reference $chip_outputs
}

# UNIT BUDGETS
# The wrapper lr_UNIT_wrap of every unit reads budgets/UNIT.sdc for the
# boundaries that lie elsewhere than half the period. The flow reads a copy
# of this file, so there the budgets are found beside SDC_FILE. OpenROAD
# gives the design's name, the synthesis an object that holds it.
set design [current_design]
if {![regexp {^\w+$} $design]} {
  set design [get_name $design]
}
if {[regexp {^lr_(.+)_wrap$} $design -> unit]} {
  if {[info exists ::env(SDC_FILE)]} {
    set budget_dir [file join [file dirname $::env(SDC_FILE)] budgets]
  } else {
    set budget_dir [file join [file dirname [info script]] budgets]
  }
  set budget [file join $budget_dir $unit.sdc]
  if {![file exists $budget]} {
    error "no port budget $budget for $design"
  }
  source $budget
}
