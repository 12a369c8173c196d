track/lr_track_cand.sv
track/lr_track_fit.sv
track/lr_track.sv
