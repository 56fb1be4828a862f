gw_nlu_out_buf.sv
gw_nlu_out.sv
