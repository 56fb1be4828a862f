gw_wgt.sv
