# INPUTS
# Registered job and settings of the register file and the error monitor
set_input_delay -max [expr {0.15 * $clock_period}] -clock clk {*}$reference [get_ports {sweep_job_desc pulse_job_desc}]
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk {*}$reference [get_ports {sweep_job_start sweep_job_active sweep_job_cfg sweep_job_abort sweep_job_halt sweep_job_done sweep_job_status pulse_job_start pulse_job_active pulse_job_cfg pulse_job_abort pulse_job_halt pulse_job_done pulse_job_status csr_ring_base csr_ring_size csr_ring_tail csr_ring_init csr_bus_timeout}]

# Record valid of every source
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk {*}$reference [get_ports {seg_records_valid dip_records_valid sweep_end_records_valid assign_records_valid track_records_valid shot_records_valid pulse_end_records_valid}]

# Record data of the dip detector and the readout engine, which leave late
set_input_delay -max [expr {0.6 * $clock_period}] -clock clk {*}$reference [get_ports {dip_records_data}]
set_input_delay -max [expr {0.55 * $clock_period}] -clock clk {*}$reference [get_ports {shot_records_data}]

# Trace points from the normalizer's fork
set_input_delay -max [expr {0.38 * $clock_period}] -clock clk {*}$reference [get_ports {trace_points_valid trace_points_data}]

# Ready of the normalizer, which follows the points valid
set_input_delay -max [expr {0.57 * $clock_period}] -clock clk {*}$reference [get_ports {ref_entries_ready}]

# OUTPUTS
# The report multiplexer gives every ready from every valid through about 3.9
# ns of logic, so the sources drive the valid at 0.2 of the period and see the
# ready at 0.65 of it (0.6 for the tracker, whose ready logic is the longest).
set_output_delay -max [expr {(1 - 0.65) * $clock_period}] -clock clk {*}$reference [get_ports {seg_records_ready dip_records_ready sweep_end_records_ready assign_records_ready}]
set_output_delay -max [expr {(1 - 0.6) * $clock_period}] -clock clk {*}$reference [get_ports {track_records_ready}]

# Registered ring state, which the tracker passes on to its commit
set_output_delay -max [expr {(1 - 0.3) * $clock_period}] -clock clk {*}$reference [get_ports {csr_ring_head csr_ring_idle csr_shot_drops csr_bus_fault}]

# Reference entries into the normalizer, whose ready depends on the valid
set_output_delay -max [expr {(1 - 0.2) * $clock_period}] -clock clk {*}$reference [get_ports {ref_entries_valid}]

# Ready into the normalizer's fork
set_output_delay -max [expr {(1 - 0.4) * $clock_period}] -clock clk {*}$reference [get_ports {trace_points_ready}]
