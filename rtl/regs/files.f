regs/lr_tone_table.sv
regs/lr_job_queue.sv
regs/lr_side_status.sv
regs/lr_regs.sv
