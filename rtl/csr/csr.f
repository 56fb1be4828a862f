gw_csr_pkg.sv
gw_csr_apb.sv
gw_csr_queue.sv
gw_csr_status.sv
gw_csr_mul.sv
gw_csr_range.sv
gw_csr_check.sv
gw_csr.sv
