[tasks]
prove default
reach_two default
search

[options]
prove: mode prove
prove: depth 1
reach_two: mode bmc
reach_two: depth 40
reach_two: expect fail
search: mode bmc
search: depth 60

[engines]
prove: smtbmc yices
reach_two: smtbmc yices
search: abc bmc3

[script]
prove: read_slang --top lr_bin_assign_fv -G NUM_SLOTS=8 -G DEPTH=8 -F rtl/lr_vna.f lr_bin_assign_fv.sv
reach_two: read_slang --top lr_bin_assign_fv -G NUM_SLOTS=8 -G DEPTH=8 -G GOAL=1 -F rtl/lr_vna.f lr_bin_assign_fv.sv
search: read_slang --top lr_bin_assign_fv -G NUM_SLOTS=8 -G DEPTH=8 -G INVARIANTS=0 -F rtl/lr_vna.f lr_bin_assign_fv.sv
prep -top lr_bin_assign_fv
memory_map

[files]
rtl ../rtl
lr_bin_assign_fv.sv
