sweep/lr_sweep_setup.sv
sweep/lr_sweep_timer.sv
sweep/lr_sweep_segment.sv
sweep/lr_sweep_buffer.sv
sweep/lr_sweep_release.sv
sweep/lr_sweep_record.sv
sweep/lr_sweep_window.sv
sweep/lr_sweep_seq.sv
