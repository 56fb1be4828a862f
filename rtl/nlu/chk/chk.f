gw_nlu_out_chk.sv
