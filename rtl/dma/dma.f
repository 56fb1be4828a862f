gw_dma_pkg.sv
gw_dma_rd_burst.sv
gw_dma_rd_words.sv
gw_dma_rd_align.sv
gw_dma_rd.sv
gw_dma_wr_src.sv
gw_dma_wr_range.sv
gw_dma_wr_beats.sv
gw_dma_wr_pack.sv
gw_dma_wr_resp.sv
gw_dma_wr.sv
gw_dma.sv
