[tasks]
two_points
reach_two_points reach

[options]
mode bmc
depth 135
reach: expect fail

[engines]
abc bmc3

[script]
two_points: read_slang --top lr_sweep_seq_fv -G POINTS=2 -F rtl/lr_vna.f lr_sweep_seq_fv.sv
reach_two_points: read_slang --top lr_sweep_seq_fv -G POINTS=2 -G GOAL=1 -F rtl/lr_vna.f lr_sweep_seq_fv.sv
prep -top lr_sweep_seq_fv

[files]
rtl ../../rtl
lr_sweep_seq_fv.sv ../lr_sweep_seq_fv.sv
