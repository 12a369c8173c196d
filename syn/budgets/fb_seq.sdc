# INPUTS
# Registered job and host writes of the register file
set_input_delay -max [expr {0.15 * $clock_period}] -clock clk {*}$reference [get_ports {job_desc}]
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk {*}$reference [get_ports {job_start job_active job_cfg job_halt host_mem_wr host_mem_sel host_mem_addr host_mem_wdata}]

# Registered command state of the readout engine
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk {*}$reference [get_ports {cmd_play_active cmd_acq_active cmd_overlap cmd_result_valid cmd_result_mask cmd_records_idle}]

# Busy from the readout engine, passed on to quiet
set_input_delay -max [expr {0.45 * $clock_period}] -clock clk {*}$reference [get_ports {busy}]

# OUTPUTS
# Registered commands. They start the chain feedback sequencer, readout engine
# (busy at 0.45), feedback sequencer (quiet at 0.6), sweep sequencer (tone
# amplitude at 0.875) and tone generator, whose units all combine it without a
# register.
set_output_delay -max [expr {(1 - 0.2) * $clock_period}] -clock clk {*}$reference [get_ports {cmd_play cmd_play_slots cmd_play_row cmd_play_length cmd_acquire cmd_acq_slots cmd_acq_row cmd_acq_delay cmd_acq_length cmd_acq_record}]
set_output_delay -max [expr {(1 - 0.6) * $clock_period}] -clock clk {*}$reference [get_ports {quiet}]
