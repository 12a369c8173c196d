# INPUTS
# Tones, see the sweep sequencer's and the readout engine's budgets
set_input_delay -max [expr {0.35 * $clock_period}] -clock clk {*}$reference [get_ports {sweep_tone_on}]
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk {*}$reference [get_ports {sweep_tone_freq pulse_tone_on pulse_tone_freq}]
set_input_delay -max [expr {0.875 * $clock_period}] -clock clk {*}$reference [get_ports {sweep_tone_amp}]

# Pulse state, see the feedback sequencer's budget
set_input_delay -max [expr {0.45 * $clock_period}] -clock clk {*}$reference [get_ports {pulse_state_busy}]
set_input_delay -max [expr {0.6 * $clock_period}] -clock clk {*}$reference [get_ports {pulse_state_quiet}]
