gw_nlu_pkg.sv
