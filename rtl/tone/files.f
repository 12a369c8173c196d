tone/lr_qtable.sv
tone/lr_qsine.sv
tone/lr_nco_lane.sv
tone/lr_tone_scale.sv
tone/lr_dac_sum.sv
tone/lr_tone_gen.sv
