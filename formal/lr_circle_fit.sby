[tasks]
depth4 default
depth8 default
reach_overlap default
reach_halt default
reach_two_waiting default
reach_no_room default
reach_second_result default
depth16

[options]
depth4: mode prove
depth8: mode prove
depth16: mode prove
reach_overlap: mode bmc
reach_overlap: depth 30
reach_overlap: expect fail
reach_halt: mode bmc
reach_halt: depth 30
reach_halt: expect fail
reach_two_waiting: mode bmc
reach_two_waiting: depth 30
reach_two_waiting: expect fail
reach_no_room: mode bmc
reach_no_room: depth 30
reach_no_room: expect fail
reach_second_result: mode bmc
reach_second_result: depth 40
reach_second_result: expect fail

[engines]
depth4: abc pdr
depth8: abc pdr
depth16: abc pdr
reach_overlap: abc bmc3
reach_halt: abc bmc3
reach_two_waiting: abc bmc3
reach_no_room: abc bmc3
reach_second_result: abc bmc3

[script]
depth4: read_slang --top lr_circle_fit_fv -G BANK_DEPTH=4 -F rtl/lr_vna.f lr_circle_fit_fv.sv
depth8: read_slang --top lr_circle_fit_fv -G BANK_DEPTH=8 -F rtl/lr_vna.f lr_circle_fit_fv.sv
depth16: read_slang --top lr_circle_fit_fv -G BANK_DEPTH=16 -F rtl/lr_vna.f lr_circle_fit_fv.sv
reach_overlap: read_slang --top lr_circle_fit_fv -G BANK_DEPTH=4 -G GOAL=1 -F rtl/lr_vna.f lr_circle_fit_fv.sv
reach_halt: read_slang --top lr_circle_fit_fv -G BANK_DEPTH=4 -G GOAL=2 -F rtl/lr_vna.f lr_circle_fit_fv.sv
reach_two_waiting: read_slang --top lr_circle_fit_fv -G BANK_DEPTH=4 -G GOAL=3 -F rtl/lr_vna.f lr_circle_fit_fv.sv
reach_no_room: read_slang --top lr_circle_fit_fv -G BANK_DEPTH=4 -G GOAL=4 -F rtl/lr_vna.f lr_circle_fit_fv.sv
reach_second_result: read_slang --top lr_circle_fit_fv -G BANK_DEPTH=4 -G GOAL=5 -F rtl/lr_vna.f lr_circle_fit_fv.sv
prep -top lr_circle_fit_fv
memory_map

[files]
rtl ../rtl
lr_circle_fit_fv.sv
