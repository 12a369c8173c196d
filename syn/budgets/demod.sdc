# INPUTS
# Control of the sweep sequencer, see its budget
set_input_delay -max [expr {0.8 * $clock_period}] -clock clk {*}$reference [get_ports {ctrl_slots ctrl_flag_first ctrl_flag_en ctrl_acc_first ctrl_acc_en ctrl_dump ctrl_exp_adjust}]

# Halt of the error monitor
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk {*}$reference [get_ports {flush}]
