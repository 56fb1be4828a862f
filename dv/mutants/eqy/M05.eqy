[gold]
read_slang @ROOT@/rtl/pkg/gw_pkg.sv @ROOT@/rtl/dma/gw_dma_pkg.sv gold.sv --top gw_dma_wr_beats
prep -top gw_dma_wr_beats

[gate]
read_slang @ROOT@/rtl/pkg/gw_pkg.sv @ROOT@/rtl/dma/gw_dma_pkg.sv gate.sv --top gw_dma_wr_beats
prep -top gw_dma_wr_beats

[strategy sat]
use sat
depth 10
