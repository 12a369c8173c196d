# INPUTS
# Registered job, tone table and verdict
set_input_delay -max [expr {0.15 * $clock_period}] -clock clk {*}$reference [get_ports {job_desc}]
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk {*}$reference [get_ports {job_start job_active job_cfg job_halt tone_table_active tone_table_pending verdict_ack verdict_verdict}]

# Pulse state, see the feedback sequencer's budget
set_input_delay -max [expr {0.45 * $clock_period}] -clock clk {*}$reference [get_ports {pulse_state_busy}]
set_input_delay -max [expr {0.6 * $clock_period}] -clock clk {*}$reference [get_ports {pulse_state_quiet}]

# Window requests through the top glue
set_input_delay -max [expr {0.65 * $clock_period}] -clock clk {*}$reference [get_ports {window_valid window_data}]

# Record ready from the report multiplexer of the DMA engine
set_input_delay -max [expr {0.65 * $clock_period}] -clock clk {*}$reference [get_ports {seg_records_ready}]

# OUTPUTS
# Quiet reaches the tone amplitude and the demodulator flags without a
# register
set_output_delay -max [expr {(1 - 0.875) * $clock_period}] -clock clk {*}$reference [get_ports {tone_amp}]
set_output_delay -max [expr {(1 - 0.8) * $clock_period}] -clock clk {*}$reference [get_ports {demod_slots demod_flag_first demod_flag_en demod_acc_first demod_acc_en demod_dump demod_exp_adjust}]

# The tone generator takes the on flag through 6.5 ns of logic and the
# frequency through 6.1 ns
set_output_delay -max [expr {(1 - 0.35) * $clock_period}] -clock clk {*}$reference [get_ports {tone_on}]
set_output_delay -max [expr {(1 - 0.2) * $clock_period}] -clock clk {*}$reference [get_ports {tone_freq}]

# Points into the normalizer, whose ready depends on the valid
set_output_delay -max [expr {(1 - 0.45) * $clock_period}] -clock clk {*}$reference [get_ports {points_valid}]

# Record valid into the report multiplexer of the DMA engine
set_output_delay -max [expr {(1 - 0.2) * $clock_period}] -clock clk {*}$reference [get_ports {seg_records_valid}]
