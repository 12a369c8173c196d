# INPUTS
# Registered job of the register file and the error monitor
set_input_delay -max [expr {0.15 * $clock_period}] -clock clk {*}$reference [get_ports {job_desc}]
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk {*}$reference [get_ports {job_start job_active job_cfg job_halt}]

# Points of the sweep sequencer, passed on to the reference ready
set_input_delay -max [expr {0.45 * $clock_period}] -clock clk {*}$reference [get_ports {points_valid}]

# Reference entries of the DMA engine
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk {*}$reference [get_ports {ref_entries_valid}]

# Fork readies
set_input_delay -max [expr {0.4 * $clock_period}] -clock clk {*}$reference [get_ports {trace_points_ready}]
set_input_delay -max [expr {0.58 * $clock_period}] -clock clk {*}$reference [get_ports {filter_points_ready}]

# OUTPUTS
# The fork's chain normalizer (data at 0.38 of the period), derivative filter
# (ready at 0.58), normalizer (norm_points_ready at 0.64) and the watching
# error monitor and circle fitter. Measured after synthesis it is about 1.4 ns
# longer than one period, so its budget is short on every side.
set_output_delay -max [expr {(1 - 0.38) * $clock_period}] -clock clk {*}$reference [get_ports {trace_points_valid trace_points_data filter_points_valid filter_points_data}]
set_output_delay -max [expr {(1 - 0.64) * $clock_period}] -clock clk {*}$reference [get_ports {norm_points_ready}]

# Normalized points, watched by the error monitor and the circle fitter. The
# valid follows the chip reset, which arrives at 0.3, without a register.
set_output_delay -max [expr {(1 - 0.4) * $clock_period}] -clock clk {*}$reference [get_ports {norm_points_valid}]
set_output_delay -max [expr {(1 - 0.4) * $clock_period}] -clock clk {*}$reference [get_ports {norm_points_data}]

# The reference ready follows the points valid
set_output_delay -max [expr {(1 - 0.57) * $clock_period}] -clock clk {*}$reference [get_ports {ref_entries_ready}]
