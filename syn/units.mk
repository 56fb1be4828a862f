# Layout units of the reduced configuration, smallest first. A unit is named by its
# layout top, which is the module itself or its wrapper in wrap/ where the module has
# interface ports. A module that repeats is laid out once.
PNR_UNITS = \
	gw_seq_track \
	gw_seq_fetch \
	gw_seq_write \
	gw_seq_compute \
	gw_seq_act \
	gw_seq_plan \
	gw_seq_hazard \
	gw_act_buf_issue \
	gw_act_buf_plan \
	gw_act_buf_line \
	gw_mult_bank_flat \
	gw_acc_buf_flat \
	gw_post_lane \
	gw_post_obuf_flat \
	gw_post_params_flat \
	gw_pe_lane \
	gw_dma_rd_flat \
	gw_dma_wr_flat \
	gw_wgt_flat \
	gw_act_buf_store \
	gw_csr_flat
