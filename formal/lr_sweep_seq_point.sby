[tasks]
track
single
comb
single_windows
comb_windows
track_windows
track_pdr
reach_track_end reach
reach_track_retry reach

[options]
track: mode prove
track: depth 3
single: mode prove
single: depth 3
comb: mode prove
comb: depth 3
single_windows: mode prove
single_windows: depth 3
comb_windows: mode prove
comb_windows: depth 3
track_windows: mode prove
track_windows: depth 3
track_pdr: mode prove
reach: mode bmc
reach_track_end: depth 400
reach_track_retry: depth 700
reach: expect fail
reach: vcd_sim on

[engines]
track: smtbmc yices
single: smtbmc yices
comb: smtbmc yices
single_windows: smtbmc yices
comb_windows: smtbmc yices
track_windows: smtbmc yices
track_pdr: abc orpos; pdr
reach: abc bmc3

[script]
track: read_slang --top lr_sweep_seq_point_fv -F rtl/lr_vna.f lr_sweep_seq_point_fv.sv
single: read_slang --top lr_sweep_seq_point_fv -G TRACK=0 -F rtl/lr_vna.f lr_sweep_seq_point_fv.sv
comb: read_slang --top lr_sweep_seq_point_fv -G TRACK=0 -G COMB=1 -G POINTS=64 -G SEGMENT_STEPS=16 -F rtl/lr_vna.f lr_sweep_seq_point_fv.sv
single_windows: read_slang --top lr_sweep_seq_point_fv -G TRACK=0 -G WINDOWS=1 -F rtl/lr_vna.f lr_sweep_seq_point_fv.sv
comb_windows: read_slang --top lr_sweep_seq_point_fv -G TRACK=0 -G COMB=1 -G POINTS=64 -G WINDOWS=1 -F rtl/lr_vna.f lr_sweep_seq_point_fv.sv
track_windows: read_slang --top lr_sweep_seq_point_fv -G WINDOWS=1 -F rtl/lr_vna.f lr_sweep_seq_point_fv.sv
track_pdr: read_slang --top lr_sweep_seq_point_fv -F rtl/lr_vna.f lr_sweep_seq_point_fv.sv
reach_track_end: read_slang --top lr_sweep_seq_point_fv -G GOAL=1 -G STEER=1 -F rtl/lr_vna.f lr_sweep_seq_point_fv.sv
reach_track_retry: read_slang --top lr_sweep_seq_point_fv -G GOAL=3 -G STEER=1 -G GOAL_RETRIES=1 -F rtl/lr_vna.f lr_sweep_seq_point_fv.sv
prep -top lr_sweep_seq_point_fv

[files]
rtl ../rtl
lr_sweep_seq_point_fv.sv
