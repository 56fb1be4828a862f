gw_pe_array.sv
