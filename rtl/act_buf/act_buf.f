gw_act_buf.sv
