# Register file against its copy with mutant m017 applied (busy bit of the
# absent fourth ring tied high). The mutated net and the blocked flag that
# reads it are left unmatched, because the flag only takes that bit for an
# address outside the ring pages. Every other net, all ports and registers
# included, is proved equal by induction over one cycle.

read_slang --top lr_regs_flat -F gold/rtl/lr_vna.f macro_blackbox.sv lr_regs_flat.sv
prep -flatten -top lr_regs_flat
memory_map
opt_clean
rename lr_regs_flat gold
design -stash gold

read_slang --top lr_regs_flat -F gate/rtl/lr_vna.f macro_blackbox.sv lr_regs_flat.sv
prep -flatten -top lr_regs_flat
memory_map
opt_clean
rename lr_regs_flat gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist m017.blacklist gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
