gw_dma.sv
