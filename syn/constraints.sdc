# Lurio-VNA top level, one 96 MHz clock. Times in ns, loads in pF.

set clock_period 10.417
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port
set_clock_uncertainty 0.15 [get_clocks clk]

# INPUTS
set data_inputs [delete_from_list [all_inputs] $clock_port]
set_input_delay -max [expr {0.3 * $clock_period}] -clock clk $data_inputs
set_input_delay -min 0.4 -clock clk $data_inputs
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs

# OUTPUTS
# The negative minimum stands for a 0.3 ns hold time at the receiving flop.
set_output_delay -max [expr {0.3 * $clock_period}] -clock clk [all_outputs]
set_output_delay -min -0.3 -clock clk [all_outputs]
set_load 0.02 [all_outputs]
