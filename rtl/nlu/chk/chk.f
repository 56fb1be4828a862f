gw_nlu_seq_chk.sv
