# Sweep segment state against its copy with mutant m026 applied (retries written into bits 4:2 of the record body)

[gold]
read_slang --top lr_sweep_segment -G NUM_SLOTS=4 -F gold/rtl/lr_vna.f macro_blackbox.sv
prep -top lr_sweep_segment
memory_map

[gate]
read_slang --top lr_sweep_segment -G NUM_SLOTS=4 -F gate/rtl/lr_vna.f macro_blackbox.sv
prep -top lr_sweep_segment
memory_map

[strategy sat]
use sat
depth 5
