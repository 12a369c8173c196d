[tasks]
prove default
reach_two default
prove16 default
reach_two16 default
reach_late16 default
prove16_list64
search
search16

[options]
prove: mode prove
prove: depth 1
prove16: mode prove
prove16: depth 1
prove16_list64: mode prove
prove16_list64: depth 1
reach_two: mode bmc
reach_two: depth 40
reach_two: expect fail
reach_two16: mode bmc
reach_two16: depth 40
reach_two16: expect fail
reach_late16: mode bmc
reach_late16: depth 45
reach_late16: expect fail
search: mode bmc
search: depth 60
search16: mode bmc
search16: depth 60

[engines]
prove: smtbmc yices
prove16: smtbmc yices
prove16_list64: smtbmc yices
reach_two: smtbmc yices
reach_two16: smtbmc yices
reach_late16: smtbmc yices
search: abc bmc3
search16: abc bmc3

[script]
prove: read_slang --top lr_bin_assign_fv -G NUM_SLOTS=8 -G DEPTH=8 -F rtl/lr_vna.f lr_bin_assign_fv.sv
prove16: read_slang --top lr_bin_assign_fv -G NUM_SLOTS=16 -G DEPTH=16 -F rtl/lr_vna.f lr_bin_assign_fv.sv
prove16_list64: read_slang --top lr_bin_assign_fv -G NUM_SLOTS=16 -G DEPTH=64 -F rtl/lr_vna.f lr_bin_assign_fv.sv
reach_two: read_slang --top lr_bin_assign_fv -G NUM_SLOTS=8 -G DEPTH=8 -G GOAL=1 -F rtl/lr_vna.f lr_bin_assign_fv.sv
reach_two16: read_slang --top lr_bin_assign_fv -G NUM_SLOTS=16 -G DEPTH=16 -G GOAL=1 -F rtl/lr_vna.f lr_bin_assign_fv.sv
reach_late16: read_slang --top lr_bin_assign_fv -G NUM_SLOTS=16 -G DEPTH=16 -G GOAL=2 -F rtl/lr_vna.f lr_bin_assign_fv.sv
search: read_slang --top lr_bin_assign_fv -G NUM_SLOTS=8 -G DEPTH=8 -G INVARIANTS=0 -F rtl/lr_vna.f lr_bin_assign_fv.sv
search16: read_slang --top lr_bin_assign_fv -G NUM_SLOTS=16 -G DEPTH=16 -G INVARIANTS=0 -F rtl/lr_vna.f lr_bin_assign_fv.sv
prep -top lr_bin_assign_fv
memory_map

[files]
rtl ../rtl
lr_bin_assign_fv.sv
