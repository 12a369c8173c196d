[tasks]
depth2
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang --top lr_fifo_fv -G WIDTH=4 -G DEPTH=2 -F rtl/lr_vna.f lr_fifo_fv.sv
depth3: read_slang --top lr_fifo_fv -G WIDTH=4 -G DEPTH=3 -F rtl/lr_vna.f lr_fifo_fv.sv
depth4: read_slang --top lr_fifo_fv -G WIDTH=4 -G DEPTH=4 -F rtl/lr_vna.f lr_fifo_fv.sv
prep -top lr_fifo_fv
memory_map

[files]
rtl ../rtl
lr_fifo_fv.sv
