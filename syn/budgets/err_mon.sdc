# INPUTS
# Registered job of the register file
set_input_delay -max [expr {0.15 * $clock_period}] -clock clk {*}$reference [get_ports {sweep_job_desc pulse_job_desc}]
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk {*}$reference [get_ports {sweep_job_start sweep_job_active sweep_job_cfg sweep_job_abort pulse_job_start pulse_job_active pulse_job_cfg pulse_job_abort ring_size}]

# Idle of the bin assigner and the circle fitter, which arrive at half the
# period and pass the AND gate of the top level on the way
set_input_delay -max [expr {0.6 * $clock_period}] -clock clk {*}$reference [get_ports {sweep_units_idle}]

# Ring state of the DMA engine
set_input_delay -max [expr {0.3 * $clock_period}] -clock clk {*}$reference [get_ports {ring_idle}]

# Registered command state of the readout engine
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk {*}$reference [get_ports {pulse_records_idle pulse_result}]

# End of the chain through the top glue
set_input_delay -max [expr {0.65 * $clock_period}] -clock clk {*}$reference [get_ports {sweep_chain_done}]

# Normalized points, watched. The ready comes from the derivative filter
# through the normalizer's fork, see the normalizer's budget.
set_input_delay -max [expr {0.4 * $clock_period}] -clock clk {*}$reference [get_ports {norm_points_valid}]
set_input_delay -max [expr {0.4 * $clock_period}] -clock clk {*}$reference [get_ports {norm_points_data}]
set_input_delay -max [expr {0.64 * $clock_period}] -clock clk {*}$reference [get_ports {norm_points_ready}]

# Candidates of the dip detector, watched. The ready comes from the DMA engine
# through the candidate record writer.
set_input_delay -max [expr {0.6 * $clock_period}] -clock clk {*}$reference [get_ports {cands_data}]
set_input_delay -max [expr {0.8 * $clock_period}] -clock clk {*}$reference [get_ports {cands_ready}]

# Record ready from the report multiplexer of the DMA engine
set_input_delay -max [expr {0.65 * $clock_period}] -clock clk {*}$reference [get_ports {sweep_records_ready}]

# OUTPUTS
# Registered job state and verdict
set_output_delay -max [expr {(1 - 0.2) * $clock_period}] -clock clk {*}$reference [get_ports {sweep_job_halt sweep_job_done sweep_job_status pulse_job_halt pulse_job_done pulse_job_status verdict_ack verdict_verdict}]

# Record valid into the multiplexers of the DMA engine, which pass it on to
# every ready
set_output_delay -max [expr {(1 - 0.2) * $clock_period}] -clock clk {*}$reference [get_ports {sweep_records_valid pulse_records_valid}]
