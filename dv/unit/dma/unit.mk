ROOT ?= $(CURDIR)
DMA_BUILD := $(ROOT)/build/dma
DMA_SRC := $(ROOT)/dv/unit/dma

UNIT_TESTS += unit-dma

.PHONY: unit-dma

unit-dma:
	mkdir -p $(DMA_BUILD)
	cd $(ROOT) && verilator --binary --timing --assert -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -O2 \
	  --top-module tb_dma -Mdir $(DMA_BUILD)/obj -o Vtb_dma \
	  -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/dma/dma.f \
	  rtl/chk/gw_fifo_chk.sv rtl/chk/gw_dma_chk.sv \
	  -I$(DMA_SRC) $(DMA_SRC)/tb_dma.sv > $(DMA_BUILD)/build.log 2>&1 \
	  || (tail -40 $(DMA_BUILD)/build.log; exit 1)
	$(DMA_BUILD)/obj/Vtb_dma | tee $(DMA_BUILD)/run.log
	grep -q "TEST PASSED" $(DMA_BUILD)/run.log
