[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top lr_rec_mux_fv -G INPUTS=3 -F rtl/lr_vna.f lr_rec_mux_fv.sv
prep -top lr_rec_mux_fv
memory_map

[files]
rtl ../rtl
lr_rec_mux_fv.sv
