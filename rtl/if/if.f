gw_acc_if.sv
gw_apb_if.sv
gw_axi_if.sv
gw_beat_if.sv
gw_desc_if.sv
gw_dma_ctl_if.sv
gw_fill_if.sv
gw_lane_if.sv
gw_mult_if.sv
gw_obuf_rd_if.sv
gw_post_ctl_if.sv
gw_rd_req_if.sv
gw_seg_if.sv
gw_wgt_ctl_if.sv
gw_wr_req_if.sv
gw_wset_if.sv
