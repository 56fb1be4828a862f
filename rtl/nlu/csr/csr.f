../../csr/gw_csr_mul.sv
gw_nlu_csr_check.sv
gw_nlu_csr.sv
