# INPUTS
# Job state, registered in the error monitor
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk {*}$reference [get_ports {sweep_job_done sweep_job_status pulse_job_done pulse_job_status}]

# Ring state of the DMA engine
set_input_delay -max [expr {0.3 * $clock_period}] -clock clk {*}$reference [get_ports {dma_csr_ring_head dma_csr_ring_idle dma_csr_shot_drops dma_csr_bus_fault}]

# Commit through the top glue's multiplexer
set_input_delay -max [expr {0.65 * $clock_period}] -clock clk {*}$reference [get_ports {tone_table_commit tone_table_commit_slot tone_table_commit_entry}]

# Pulse state, passed on by the readout engine and the feedback sequencer
set_input_delay -max [expr {0.45 * $clock_period}] -clock clk {*}$reference [get_ports {pulse_state_busy}]
set_input_delay -max [expr {0.6 * $clock_period}] -clock clk {*}$reference [get_ports {pulse_state_quiet}]

# OUTPUTS
# Registered job and settings, read by most units. The descriptor arrives
# earliest because the normalizer passes it on to its output streams.
set_output_delay -max [expr {(1 - 0.15) * $clock_period}] -clock clk {*}$reference [get_ports {sweep_job_desc pulse_job_desc}]
set_output_delay -max [expr {(1 - 0.2) * $clock_period}] -clock clk {*}$reference [get_ports {sweep_job_start sweep_job_active sweep_job_cfg sweep_job_abort pulse_job_start pulse_job_active pulse_job_cfg pulse_job_abort tone_table_active tone_table_pending dma_csr_ring_base dma_csr_ring_size dma_csr_ring_tail dma_csr_ring_init dma_csr_bus_timeout host_mem_wr host_mem_sel host_mem_addr host_mem_wdata}]
