../../csr/gw_csr_pkg.sv
../../csr/gw_csr_apb.sv
../../csr/gw_csr_queue.sv
../../csr/gw_csr_status.sv
../../csr/gw_csr_mul.sv
../../csr/gw_csr_range.sv
gw_nlu_csr_check.sv
gw_nlu_csr.sv
