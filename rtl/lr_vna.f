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
if/lr_window_if.sv
if/lr_fit_if.sv
if/lr_pulse_cmd_if.sv
common/lr_sync.sv
common/lr_ram_sp.sv
common/lr_ram_2p.sv
common/lr_fifo.sv
common/lr_pacer.sv
common/lr_stream_fork.sv
common/lr_mul.sv
top/lr_top_glue.sv
tone/lr_qtable.sv
tone/lr_qsine.sv
tone/lr_nco_lane.sv
tone/lr_tone_scale.sv
tone/lr_dac_sum.sv
tone/lr_tone_gen.sv
demod/lr_demod_mix.sv
demod/lr_demod_weight.sv
demod/lr_demod_dump.sv
demod/lr_demod.sv
regs/lr_tone_table.sv
regs/lr_job_queue.sv
regs/lr_side_status.sv
regs/lr_regs.sv
err/lr_err_side.sv
err/lr_err_mon.sv
sweep/lr_sweep_setup.sv
sweep/lr_sweep_timer.sv
sweep/lr_sweep_segment.sv
sweep/lr_sweep_buffer.sv
sweep/lr_sweep_release.sv
sweep/lr_sweep_record.sv
sweep/lr_sweep_window.sv
sweep/lr_sweep_seq.sv
norm/lr_norm_delay.sv
norm/lr_norm_align.sv
norm/lr_norm_split_add.sv
norm/lr_norm_rotate.sv
norm/lr_norm_vector.sv
norm/lr_norm_divisor.sv
norm/lr_norm_recip.sv
norm/lr_norm_cmul.sv
norm/lr_norm_bfp.sv
norm/lr_norm_fixed.sv
norm/lr_norm_buffer.sv
norm/lr_normalizer.sv
fit/lr_fit_pkg.sv
fit/lr_fit_fmul.sv
fit/lr_fit_fadd.sv
fit/lr_fit_fload.sv
fit/lr_fit_fstore.sv
fit/lr_fit_frecip.sv
fit/lr_fit_fsqrt0.sv
fit/lr_fit_vector.sv
fit/lr_fit_moments.sv
fit/lr_fit_angles.sv
fit/lr_fit_seq.sv
fit/lr_fit_report.sv
fit/lr_fit_datapath.sv
track/lr_track_cand.sv
track/lr_track_fit.sv
track/lr_track.sv
dip/lr_dip_pkg.sv
dip/lr_dip_divider.sv
dip/lr_dip_queue.sv
dip/lr_deriv_stitch.sv
dip/lr_deriv_filter.sv
dip/lr_dip_cand_out.sv
dip/lr_dip_detect.sv
dip/lr_cand_record.sv
dma/lr_dma_ring.sv
dma/lr_dma_write.sv
dma/lr_dma_read.sv
dma/lr_dma.sv
dma/lr_trace_pack.sv
dma/lr_rec_mux.sv
assign/lr_assign_pkg.sv
assign/lr_assign_sort.sv
assign/lr_assign_window.sv
assign/lr_assign_commit.sv
assign/lr_bin_assign.sv
readout/lr_readout_mem.sv
readout/lr_readout_play.sv
readout/lr_readout_acq.sv
readout/lr_readout_rotate.sv
readout/lr_readout_record.sv
readout/lr_readout.sv
fbseq/lr_fb_program.sv
fbseq/lr_fb_seq.sv
lr_vna_top.sv
fit/lr_fit_store.sv
fit/lr_fit_results.sv
fit/lr_circle_fit.sv
