pkg/lr_pkg.sv
if/lr_stream_if.sv
if/lr_job_if.sv
if/lr_tone_src_if.sv
if/lr_pulse_state_if.sv
if/lr_phasor_if.sv
if/lr_demod_ctrl_if.sv
if/lr_acq_if.sv
if/lr_verdict_if.sv
if/lr_tone_table_if.sv
if/lr_dma_csr_if.sv
if/lr_err_event_if.sv
common/lr_sync.sv
common/lr_ram_sp.sv
common/lr_ram_2p.sv
common/lr_fifo.sv
common/lr_pacer.sv
common/lr_stream_fork.sv
lr_vna_top.sv
