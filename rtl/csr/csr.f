gw_csr.sv
