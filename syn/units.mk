# Layout units of the reduced configuration, smallest first. A unit is named by its
# layout top, which is the module itself or its wrapper in wrap/ where the module has
# interface ports. A module that repeats is laid out once.
PNR_UNITS = \
	gw_dma_wr_beats \
	gw_dma_wr_range \
	gw_act_buf_issue \
	gw_seq_fetch \
	gw_dma_wr_resp \
	gw_seq_track \
	gw_post_lane \
	gw_act_buf_plan \
	gw_acc_buf_flat \
	gw_post_params_flat \
	gw_seq_plan \
	gw_dma_wr_pack \
	gw_act_buf_line \
	gw_dma_wr_src_flat \
	gw_mult_bank_flat \
	gw_seq_compute \
	gw_seq_write \
	gw_seq_act \
	gw_post_obuf_flat \
	gw_seq_hazard \
	gw_act_buf_store \
	gw_wgt_flat \
	gw_pe_lane \
	gw_dma_wr_queue_flat \
	gw_dma_rd_flat \
	gw_csr_flat

# Die edge in micrometres for units whose ports, not their cells, set the size. The
# pins are placed on M4 and M5 two tracks apart, about ten to the micrometre of die
# edge, and each edge below holds the ports with a quarter to spare while the cells
# fill at most 40% of the core. The other units take their die from CORE_UTILIZATION.
gw_seq_fetch_DIE = 90
gw_seq_write_DIE = 90
gw_seq_compute_DIE = 90
gw_seq_act_DIE = 100
gw_seq_hazard_DIE = 130
gw_act_buf_issue_DIE = 45
gw_act_buf_line_DIE = 66
gw_mult_bank_flat_DIE = 72
gw_post_params_flat_DIE = 90
gw_pe_lane_DIE = 92
gw_wgt_flat_DIE = 150

# Hold repair margin in picoseconds, where the default of config.mk is not enough. The
# RAM macros of gw_acc_buf_flat are clocked from a later branch of the tree than the
# registers that drive their data pins, and 20 ps left one such path 1.4 ps short at BC
# after routing.
gw_acc_buf_flat_HOLD_MARGIN = 40

# The W data queue of gw_dma_wr is the library FIFO at the queue's parameters.
gw_dma_wr_queue_flat_MODULE = gw_fifo
gw_dma_wr_queue_flat_DIR = dma

# Layout units of the nonlinear unit, smallest first. The block has no reduced size, so
# these are built at its own parameters. gw_nlu_ratio is laid out once for its 17
# instances in gw_nlu_eval and gw_nlu_out, and the slot banks of gw_nlu_reduce once for
# their 16 instances each. gw_nlu_exp_tables is left out because it is combinational and
# has no clock to time against.
NLU_PNR_UNITS = \
	gw_nlu_reduce_sum_bank \
	gw_nlu_seq_track \
	gw_nlu_reduce_bank \
	gw_nlu_seq_progress \
	gw_nlu_out_buf_flat \
	gw_nlu_ratio \
	gw_nlu_table_flat \
	gw_nlu_seq_admit \
	gw_nlu_seq_write \
	gw_nlu_recip \
	gw_nlu_exp_step \
	gw_nlu_reduce_tree \
	gw_nlu_reduce_lookup \
	gw_nlu_seq_walk \
	gw_nlu_csr_flat

# The sequencer's list also holds gw_nlu_seq, which imports the DMA package.
nlu_seq_LISTS = dma/dma.f

gw_nlu_seq_progress_DIE = 55
gw_nlu_seq_admit_DIE = 60
gw_nlu_reduce_lookup_DIE = 90

# macros that the unit's stores map to
gw_nlu_reduce_bank_MACROS = fakeregfile_32x46
gw_nlu_reduce_sum_bank_MACROS = fakeregfile_64x64
gw_nlu_out_buf_flat_MACROS = fakeram7_64x256
gw_nlu_table_flat_MACROS = fakeregfile_128x64

# gw_nlu_eval instantiates the reciprocal with the width of its recip_tag_t.
gw_nlu_recip_PARAMS = TAG_W 58
