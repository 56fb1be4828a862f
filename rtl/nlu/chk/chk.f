gw_nlu_table_chk.sv
gw_nlu_reduce_chk.sv
