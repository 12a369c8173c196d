# Constraints for synthesis, before placement.

source [file join [file dirname [info script]] constraints.sdc]

# The reset net is still one unbuffered net of full fan-out here, so only
# data paths are timed. Placement buffers it and the layout times it again.
set_false_path -from [get_ports rst_n]
