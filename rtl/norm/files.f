norm/lr_norm_delay.sv
norm/lr_norm_align.sv
norm/lr_norm_split_add.sv
norm/lr_norm_rotate.sv
norm/lr_norm_vector.sv
norm/lr_norm_divisor.sv
norm/lr_norm_recip.sv
norm/lr_norm_cmul.sv
norm/lr_norm_bfp.sv
norm/lr_norm_fixed.sv
norm/lr_norm_buffer.sv
norm/lr_normalizer.sv
