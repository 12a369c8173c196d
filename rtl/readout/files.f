readout/lr_readout_mem.sv
readout/lr_readout_play.sv
readout/lr_readout_acq.sv
readout/lr_readout_rotate.sv
readout/lr_readout_record.sv
readout/lr_readout.sv
