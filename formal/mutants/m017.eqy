# Register file against its copy with mutant m017 applied (busy bit of the
# absent fourth ring tied high), at four slots. The busy vector differs in that
# bit, so it is left unmatched. The blocked flag reads the bit through the ring
# index registered in the cycle before the access, so that register, the ring
# flag beside it, every name of the registered word address and the decode in
# front of them are left unmatched too. The partition of the flag then reaches
# back to the address, and one step of induction shows that a registered ring
# index of 3 never comes with the ring flag, because index 3 is never a ring
# register.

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
gold-nomatch u_regs.target_next
gate-nomatch u_regs.target_next
gold-nomatch u_regs.ring_config_next
gate-nomatch u_regs.ring_config_next
gold-nomatch u_regs.request_ring_config
gate-nomatch u_regs.request_ring_config
gold-nomatch u_regs.request_word
gate-nomatch u_regs.request_word
gold-nomatch u_regs.write_desc_index
gate-nomatch u_regs.write_desc_index
gold-nomatch u_regs.write_cfg_index
gate-nomatch u_regs.write_cfg_index
gold-nomatch u_regs.write_ring_index
gate-nomatch u_regs.write_ring_index
gold-nomatch u_regs.write_ring_field
gate-nomatch u_regs.write_ring_field
gold-nomatch u_regs.write_tone_slot
gate-nomatch u_regs.write_tone_slot
gold-nomatch u_regs.write_tone_field
gate-nomatch u_regs.write_tone_field
gold-nomatch u_regs.u_tone_table.stage_slot
gate-nomatch u_regs.u_tone_table.stage_slot
gold-nomatch u_regs.u_tone_table.stage_field
gate-nomatch u_regs.u_tone_table.stage_field

[strategy sat]
use sat
depth 5
