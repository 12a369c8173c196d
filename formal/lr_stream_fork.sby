[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top lr_stream_fork_fv -G WIDTH=4 -F rtl/lr_vna.f lr_stream_fork_fv.sv
prep -top lr_stream_fork_fv

[files]
rtl ../rtl
lr_stream_fork_fv.sv
