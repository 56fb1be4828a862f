gw_nlu_top.sv
