checkers/lr_stream_checker.sv
checkers/lr_fifo_checker.sv
checkers/lr_ram_2p_checker.sv
checkers/lr_pacer_checker.sv
