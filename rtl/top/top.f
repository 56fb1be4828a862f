gw_top.sv
