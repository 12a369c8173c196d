# INPUTS
# Registered job, tone table and host writes of the register file
set_input_delay -max [expr {0.15 * $clock_period}] -clock clk {*}$reference [get_ports {job_desc}]
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk {*}$reference [get_ports {job_start job_active job_cfg job_halt tone_table_active tone_table_pending host_mem_wr host_mem_sel host_mem_addr host_mem_wdata}]

# Candidates of the dip detector, see its budget
set_input_delay -max [expr {0.6 * $clock_period}] -clock clk {*}$reference [get_ports {cands_data}]
set_input_delay -max [expr {0.8 * $clock_period}] -clock clk {*}$reference [get_ports {cands_ready}]

# Window ready through the top glue
set_input_delay -max [expr {0.65 * $clock_period}] -clock clk {*}$reference [get_ports {windows_ready}]

# Record ready of the report multiplexer, see the DMA engine's budget
set_input_delay -max [expr {0.65 * $clock_period}] -clock clk {*}$reference [get_ports {records_ready}]

# OUTPUTS
# Record valid into the report multiplexer of the DMA engine
set_output_delay -max [expr {(1 - 0.2) * $clock_period}] -clock clk {*}$reference [get_ports {records_valid}]
