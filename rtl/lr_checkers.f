checkers/lr_stream_checker.sv
checkers/lr_fifo_checker.sv
checkers/lr_ram_2p_checker.sv
checkers/lr_pacer_checker.sv
checkers/lr_tone_gen_checker.sv
checkers/lr_demod_checker.sv
checkers/lr_regs_checker.sv
checkers/lr_job_queue_checker.sv
checkers/lr_tone_table_checker.sv
checkers/lr_err_side_checker.sv
checkers/lr_err_mon_checker.sv
checkers/lr_fb_seq_checker.sv
checkers/lr_sweep_seq_checker.sv
checkers/lr_track_checker.sv
checkers/lr_normalizer_checker.sv
checkers/lr_fit_datapath_checker.sv
checkers/lr_deriv_filter_checker.sv
checkers/lr_deriv_stitch_checker.sv
checkers/lr_dip_detect_checker.sv
checkers/lr_dip_cand_out_checker.sv
checkers/lr_cand_record_checker.sv
checkers/lr_dma_ring_checker.sv
checkers/lr_dma_write_checker.sv
checkers/lr_dma_read_checker.sv
checkers/lr_trace_pack_checker.sv
checkers/lr_rec_mux_checker.sv
checkers/lr_bin_assign_checker.sv
checkers/formal_props/lr_fifo_order_props.sv
checkers/formal_props/lr_pacer_stall_props.sv
checkers/formal_props/lr_rec_mux_props.sv
checkers/formal_props/lr_stream_fork_props.sv
checkers/formal_props/lr_sweep_seq_end_props.sv
checkers/formal_props/lr_tone_gen_owner_props.sv
checkers/lr_readout_checker.sv
checkers/lr_readout_mem_checker.sv
checkers/lr_drain_checker.sv
checkers/lr_vna_top_checker.sv
checkers/lr_circle_fit_checker.sv
