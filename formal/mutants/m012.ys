# Record ring against its copy with mutant m012 applied (burst_last resets to
# one), for both settings of DROP_SHOTS. The mutated register and the two nets
# that carry it into the burst tracker are left unmatched. Every other net,
# the tracker's storage and all ports included, is proved equal by induction
# over two cycles.

# DROP_SHOTS = 0
read_slang --top lr_dma_ring_granted -G DROP_SHOTS=0 -F gold/rtl/lr_vna.f lr_dma_ring_granted.sv
prep -flatten -top lr_dma_ring_granted
memory_map
opt_clean
rename lr_dma_ring_granted gold
design -stash gold

read_slang --top lr_dma_ring_granted -G DROP_SHOTS=0 -F gate/rtl/lr_vna.f lr_dma_ring_granted.sv
prep -flatten -top lr_dma_ring_granted
memory_map
opt_clean
rename lr_dma_ring_granted gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist m012.blacklist gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
design -reset

# DROP_SHOTS = 1
read_slang --top lr_dma_ring_granted -G DROP_SHOTS=1 -F gold/rtl/lr_vna.f lr_dma_ring_granted.sv
prep -flatten -top lr_dma_ring_granted
memory_map
opt_clean
rename lr_dma_ring_granted gold
design -stash gold

read_slang --top lr_dma_ring_granted -G DROP_SHOTS=1 -F gate/rtl/lr_vna.f lr_dma_ring_granted.sv
prep -flatten -top lr_dma_ring_granted
memory_map
opt_clean
rename lr_dma_ring_granted gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist m012.blacklist gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
design -reset
