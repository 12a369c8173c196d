# Normalizer against its copy with mutant m003 applied (ramp angle taken as ramp[40:8])

[gold]
read_slang --top lr_normalizer_flat -F gold/rtl/lr_vna.f macro_blackbox.sv lr_normalizer_flat.sv
prep -top lr_normalizer_flat
memory_map

[gate]
read_slang --top lr_normalizer_flat -F gate/rtl/lr_vna.f macro_blackbox.sv lr_normalizer_flat.sv
prep -top lr_normalizer_flat
memory_map

[strategy sat]
use sat
depth 5
