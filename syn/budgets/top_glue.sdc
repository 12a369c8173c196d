# INPUTS
# Job kind of the register file
set_input_delay -max [expr {0.15 * $clock_period}] -clock clk {*}$reference [get_ports {sweep_kind}]

# OUTPUTS
# The hand-off multiplexers are combinational. The tracker and the bin
# assigner drive them at half the period and their receivers (sweep sequencer,
# register file, error monitor) see the result at 0.65 of it, so the glue has
# 0.15 of the period.
set_output_delay -max [expr {(1 - 0.65) * $clock_period}] -clock clk {*}$reference [get_ports {window_valid window_data track_window_ready research_window_ready sweep_chain_done commit commit_slot commit_entry}]
