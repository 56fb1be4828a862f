gw_nlu_ratio.sv
