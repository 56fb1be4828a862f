gw_nlu_csr_chk.sv
