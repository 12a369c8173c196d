# INPUTS
# Registered job, tone table and host writes of the register file
set_input_delay -max [expr {0.15 * $clock_period}] -clock clk {*}$reference [get_ports {job_desc}]
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk {*}$reference [get_ports {job_start job_active job_cfg job_halt tone_table_active tone_table_pending host_mem_wr host_mem_sel host_mem_addr host_mem_wdata}]

# Registered commands of the feedback sequencer, passed on to busy
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk {*}$reference [get_ports {cmd_play cmd_play_slots cmd_play_row cmd_play_length cmd_acquire cmd_acq_slots cmd_acq_row cmd_acq_delay cmd_acq_length cmd_acq_record}]

# OUTPUTS
# Busy follows the commands through about 2.2 ns of logic, see the feedback
# sequencer's budget
set_output_delay -max [expr {(1 - 0.45) * $clock_period}] -clock clk {*}$reference [get_ports {busy}]

# Registered command state, which the feedback sequencer passes on to quiet
set_output_delay -max [expr {(1 - 0.2) * $clock_period}] -clock clk {*}$reference [get_ports {cmd_play_active cmd_acq_active cmd_overlap cmd_result_valid cmd_result_mask cmd_records_idle}]

# Registered tone, whose on flag and frequency the tone generator takes
# through over 6 ns of logic
set_output_delay -max [expr {(1 - 0.2) * $clock_period}] -clock clk {*}$reference [get_ports {tone_on tone_freq}]

# Record valid into the readout multiplexer of the DMA engine, which passes it
# on to the ready
set_output_delay -max [expr {(1 - 0.2) * $clock_period}] -clock clk {*}$reference [get_ports {records_valid}]
set_output_delay -max [expr {(1 - 0.55) * $clock_period}] -clock clk {*}$reference [get_ports {records_data}]
