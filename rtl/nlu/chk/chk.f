gw_nlu_eval_chk.sv
gw_nlu_out_chk.sv
gw_nlu_seq_chk.sv
