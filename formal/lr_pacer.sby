[tasks]
spacing32
spacing4

[options]
mode prove

[engines]
abc pdr

[script]
spacing32: read_slang --top lr_pacer_fv -G NUM_SLOTS=4 -G SPACING=32 -F rtl/lr_vna.f lr_pacer_fv.sv
spacing4: read_slang --top lr_pacer_fv -G NUM_SLOTS=2 -G SPACING=4 -F rtl/lr_vna.f lr_pacer_fv.sv
prep -top lr_pacer_fv

[files]
rtl ../rtl
lr_pacer_fv.sv
