gw_csr_mul.sv
gw_csr_check.sv
gw_csr.sv
