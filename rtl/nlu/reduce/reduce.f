gw_nlu_reduce_pkg.sv
gw_nlu_reduce_bank.sv
gw_nlu_reduce_lookup.sv
gw_nlu_reduce_tree.sv
gw_nlu_reduce_sum_bank.sv
gw_nlu_reduce_sum.sv
gw_nlu_reduce.sv
