gw_acc_buf_chk.sv
gw_act_buf_chk.sv
gw_csr_apb_chk.sv
gw_csr_queue_chk.sv
gw_csr_status_chk.sv
gw_csr_order_chk.sv
gw_csr_chk.sv
gw_dma_chk.sv
gw_fifo_chk.sv
gw_pe_array_chk.sv
gw_post_chk.sv
gw_seq_chk.sv
gw_wgt_chk.sv
