gw_nlu_eval_chk.sv
