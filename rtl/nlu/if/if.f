gw_nlu_desc_if.sv
gw_nlu_cmd_if.sv
gw_nlu_retire_if.sv
gw_nlu_eval_if.sv
gw_nlu_twrite_if.sv
gw_nlu_recip_if.sv
gw_nlu_beat_if.sv
gw_nlu_slot_if.sv
