checkers/lr_regs_checker.sv
checkers/lr_job_queue_checker.sv
checkers/lr_tone_table_checker.sv
