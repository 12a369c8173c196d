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

# INPUTS
set data_inputs [delete_from_list [all_inputs] $clock_port]
set_input_delay -max [expr {0.3 * $clock_period}] -clock clk {*}$reference $data_inputs
set_input_delay -min 0.4 -clock clk {*}$reference $data_inputs
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs

# OUTPUTS
# The negative minimum stands for a 0.3 ns hold time at the receiving flop.
set_output_delay -max [expr {0.3 * $clock_period}] -clock clk {*}$reference [all_outputs]
set_output_delay -min -0.3 -clock clk {*}$reference [all_outputs]
set_load 0.02 [all_outputs]
