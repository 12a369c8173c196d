# INPUTS
# Registered job of the register file
set_input_delay -max [expr {0.15 * $clock_period}] -clock clk {*}$reference [get_ports {job_desc}]
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk {*}$reference [get_ports {job_start job_active job_cfg job_halt}]

# Normalized points, see the normalizer's budget
set_input_delay -max [expr {0.4 * $clock_period}] -clock clk {*}$reference [get_ports {points_valid}]
set_input_delay -max [expr {0.4 * $clock_period}] -clock clk {*}$reference [get_ports {points_data}]
set_input_delay -max [expr {0.64 * $clock_period}] -clock clk {*}$reference [get_ports {points_ready}]
