# INPUTS
# Registered job of the register file
set_input_delay -max [expr {0.15 * $clock_period}] -clock clk {*}$reference [get_ports {job_desc}]
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk {*}$reference [get_ports {job_start job_active job_cfg job_halt}]

# Derivative points, see the outputs
set_input_delay -max [expr {0.33 * $clock_period}] -clock clk {*}$reference [get_ports {deriv_points_valid deriv_points_data}]

# Record ready of the report multiplexer, passed on to the candidate ready
set_input_delay -max [expr {0.65 * $clock_period}] -clock clk {*}$reference [get_ports {dip_records_ready}]

# OUTPUTS
# The ready follows the point data through about 3.4 ns of logic. The
# derivative filter drives the data at 0.33 of the period and sees the ready
# at 0.7 of it.
set_output_delay -max [expr {(1 - 0.7) * $clock_period}] -clock clk {*}$reference [get_ports {deriv_points_ready}]

# Candidate and record data leave about 5.5 ns after the clock
set_output_delay -max [expr {(1 - 0.6) * $clock_period}] -clock clk {*}$reference [get_ports {cands_data dip_records_data}]

# The candidate ready follows the record ready of the DMA engine, which
# arrives at 0.65
set_output_delay -max [expr {(1 - 0.8) * $clock_period}] -clock clk {*}$reference [get_ports {cands_ready}]

# Record valid into the report multiplexer of the DMA engine
set_output_delay -max [expr {(1 - 0.2) * $clock_period}] -clock clk {*}$reference [get_ports {dip_records_valid}]
