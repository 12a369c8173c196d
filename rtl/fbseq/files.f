fbseq/lr_fb_program.sv
fbseq/lr_fb_seq.sv
