gw_nlu_reduce_sum.sv
gw_nlu_reduce.sv
