[tasks]
track prove
single prove
comb prove
track_windows prove
single_windows prove
comb_windows prove
reach_end reach
reach_retry reach
reach_window reach
reach_comb reach

[options]
prove: mode prove
prove: depth 1
reach: mode bmc
reach: expect fail
reach: vcd_sim on
reach_end: depth 400
reach_retry: depth 700
reach_window: depth 500
reach_comb: depth 250

[engines]
prove: smtbmc yices
reach: abc bmc3

[script]
track: read_slang --top lr_sweep_seq_fv -F rtl/lr_vna.f lr_sweep_seq_fv.sv
single: read_slang --top lr_sweep_seq_fv -G TRACK=0 -F rtl/lr_vna.f lr_sweep_seq_fv.sv
comb: read_slang --top lr_sweep_seq_fv -G TRACK=0 -G COMB=1 -G POINTS=64 -G SEGMENT_STEPS=16 -F rtl/lr_vna.f lr_sweep_seq_fv.sv
track_windows: read_slang --top lr_sweep_seq_fv -G WINDOWS=1 -F rtl/lr_vna.f lr_sweep_seq_fv.sv
single_windows: read_slang --top lr_sweep_seq_fv -G TRACK=0 -G WINDOWS=1 -F rtl/lr_vna.f lr_sweep_seq_fv.sv
comb_windows: read_slang --top lr_sweep_seq_fv -G TRACK=0 -G COMB=1 -G POINTS=64 -G WINDOWS=1 -F rtl/lr_vna.f lr_sweep_seq_fv.sv
reach_end: read_slang --top lr_sweep_seq_fv -G GOAL=1 -G STEER=1 -F rtl/lr_vna.f lr_sweep_seq_fv.sv
reach_retry: read_slang --top lr_sweep_seq_fv -G GOAL=3 -G STEER=1 -G GOAL_RETRIES=1 -F rtl/lr_vna.f lr_sweep_seq_fv.sv
reach_window: read_slang --top lr_sweep_seq_fv -G TRACK=0 -G WINDOWS=1 -G GOAL=2 -G STEER=1 -G GOAL_RETRIES=1 -F rtl/lr_vna.f lr_sweep_seq_fv.sv
reach_comb: read_slang --top lr_sweep_seq_fv -G TRACK=0 -G COMB=1 -G POINTS=64 -G GOAL=4 -G STEER=1 -G GOAL_RETRIES=1 -F rtl/lr_vna.f lr_sweep_seq_fv.sv
prep -top lr_sweep_seq_fv

[files]
rtl ../rtl
lr_sweep_seq_fv.sv
