gw_pe_csa.sv
gw_pe_csa_tree.sv
gw_pe_term.sv
gw_pe_lane.sv
gw_pe_array.sv
