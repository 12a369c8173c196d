# Normalizer against its copy with mutant m004 applied (reference delay chain
# 3 * MANT_W wide). The chain's stages are packed in one vector whose bit
# positions differ between the two widths, so the chain is left unmatched and
# proved through its twelve stages.

[gold]
read_slang --top lr_normalizer_flat -F gold/rtl/lr_vna.f macro_blackbox.sv lr_normalizer_flat.sv
prep -top lr_normalizer_flat
memory_map

[gate]
read_slang --top lr_normalizer_flat -F gate/rtl/lr_vna.f macro_blackbox.sv lr_normalizer_flat.sv
prep -top lr_normalizer_flat
memory_map

[match *]
gold-nomatch u_normalizer.u_ref_delay.chain
gate-nomatch u_normalizer.u_ref_delay.chain

[strategy sat]
use sat
depth 16
