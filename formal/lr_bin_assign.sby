[tasks]
prove
reach_two

[options]
prove: mode prove
reach_two: mode bmc
reach_two: depth 60
reach_two: expect fail

[engines]
prove: abc pdr
reach_two: abc bmc3

[script]
prove: read_slang --top lr_bin_assign_fv -G NUM_SLOTS=4 -G DEPTH=4 -F rtl/lr_vna.f lr_bin_assign_fv.sv
reach_two: read_slang --top lr_bin_assign_fv -G NUM_SLOTS=4 -G DEPTH=4 -G GOAL=1 -F rtl/lr_vna.f lr_bin_assign_fv.sv
prep -top lr_bin_assign_fv
memory_map

[files]
rtl ../rtl
lr_bin_assign_fv.sv
