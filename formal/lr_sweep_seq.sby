[tasks]
one_point
reach_end reach
reach_retry reach

[options]
mode bmc
depth 100
reach: expect fail

[engines]
abc bmc3

[script]
one_point: read_slang --top lr_sweep_seq_fv -G POINTS=1 -F rtl/lr_vna.f lr_sweep_seq_fv.sv
reach_end: read_slang --top lr_sweep_seq_fv -G POINTS=1 -G GOAL=1 -F rtl/lr_vna.f lr_sweep_seq_fv.sv
reach_retry: read_slang --top lr_sweep_seq_fv -G POINTS=1 -G GOAL=2 -F rtl/lr_vna.f lr_sweep_seq_fv.sv
prep -top lr_sweep_seq_fv

[files]
rtl ../rtl
lr_sweep_seq_fv.sv
