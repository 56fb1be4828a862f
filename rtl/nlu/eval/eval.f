gw_nlu_exp_tables.sv
gw_nlu_exp_step.sv
gw_nlu_exp.sv
gw_nlu_recip.sv
gw_nlu_ratio.sv
gw_nlu_eval.sv
