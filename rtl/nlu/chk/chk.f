../../chk/gw_dma_chk.sv
../../chk/gw_fifo_chk.sv
../../chk/gw_csr_apb_chk.sv
../../chk/gw_csr_queue_chk.sv
../../chk/gw_csr_status_chk.sv
../../chk/gw_csr_order_chk.sv
gw_nlu_csr_chk.sv
gw_nlu_eval_chk.sv
gw_nlu_out_chk.sv
gw_nlu_reduce_chk.sv
gw_nlu_seq_chk.sv
gw_nlu_table_chk.sv
