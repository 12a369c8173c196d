# Register file against its copy with mutant m017 applied (busy bit of the
# absent fourth ring tied high), at four slots. The busy vector differs in that
# bit, so it is left unmatched. The ring-register decode is left unmatched too,
# so the partition of the blocked flag reaches back to the address: the flag
# reads the bit only for ring index 3, which is never a ring register.

[gold]
read_slang --top lr_regs_flat -G NUM_SLOTS=4 -F gold/rtl/lr_vna.f macro_blackbox.sv lr_regs_flat.sv
prep -top lr_regs_flat
memory_map

[gate]
read_slang --top lr_regs_flat -G NUM_SLOTS=4 -F gate/rtl/lr_vna.f macro_blackbox.sv lr_regs_flat.sv
prep -top lr_regs_flat
memory_map

[match *]
gold-nomatch u_regs.ring_side_busy
gate-nomatch u_regs.ring_side_busy
gold-nomatch u_regs.ring_is_register
gate-nomatch u_regs.ring_is_register

[strategy sat]
use sat
depth 5
