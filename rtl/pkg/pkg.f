gw_pkg.sv
