demod/lr_demod_mix.sv
demod/lr_demod_weight.sv
demod/lr_demod_dump.sv
demod/lr_demod.sv
