track/lr_track_cand.sv
track/lr_track.sv
