gw_nlu_seq_pkg.sv
gw_nlu_seq_admit.sv
gw_nlu_seq_cursor.sv
gw_nlu_seq_walk.sv
gw_nlu_seq_progress.sv
gw_nlu_seq_write.sv
gw_nlu_seq_track.sv
gw_nlu_seq.sv
