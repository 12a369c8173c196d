[tasks]
small
large

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
small: read_slang --top lr_tone_gen_fv -G NUM_SLOTS=2 -G LANES=2 -F rtl/lr_vna.f lr_tone_gen_fv.sv lr_tone_gen_phase_fv.sv
large: read_slang --top lr_tone_gen_fv -G NUM_SLOTS=2 -G LANES=4 -F rtl/lr_vna.f lr_tone_gen_fv.sv lr_tone_gen_phase_fv.sv
prep -top lr_tone_gen_fv

[files]
rtl ../rtl
lr_tone_gen_fv.sv
lr_tone_gen_phase_fv.sv
