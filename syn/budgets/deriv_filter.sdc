# INPUTS
# Registered job of the register file
set_input_delay -max [expr {0.15 * $clock_period}] -clock clk {*}$reference [get_ports {job_desc}]
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk {*}$reference [get_ports {job_start job_active job_cfg job_halt}]

# Filter points from the normalizer's fork, see the normalizer's budget
set_input_delay -max [expr {0.38 * $clock_period}] -clock clk {*}$reference [get_ports {filter_points_valid filter_points_data}]

# Ready of the dip detector, see its budget
set_input_delay -max [expr {0.7 * $clock_period}] -clock clk {*}$reference [get_ports {deriv_points_ready}]

# OUTPUTS
# The ready follows the point data through about 2.2 ns of logic
set_output_delay -max [expr {(1 - 0.58) * $clock_period}] -clock clk {*}$reference [get_ports {filter_points_ready}]
set_output_delay -max [expr {(1 - 0.33) * $clock_period}] -clock clk {*}$reference [get_ports {deriv_points_valid deriv_points_data}]
