ROOT ?= $(abspath .)

DATAPATH_BUILD := $(ROOT)/build/datapath
DATAPATH_SEEDS := 1 2 3
DATAPATH_SOURCES := \
	-F $(ROOT)/rtl/pkg/pkg.f \
	-F $(ROOT)/rtl/if/if.f \
	-F $(ROOT)/rtl/lib/lib.f \
	-F $(ROOT)/rtl/wgt/wgt.f \
	-F $(ROOT)/rtl/mult_bank/mult_bank.f \
	-F $(ROOT)/rtl/pe_array/pe_array.f \
	$(ROOT)/rtl/chk/gw_fifo_chk.sv \
	$(ROOT)/rtl/chk/gw_wgt_chk.sv \
	$(ROOT)/rtl/chk/gw_pe_array_chk.sv \
	$(ROOT)/dv/unit/datapath/tb_datapath.sv

UNIT_TESTS += unit-datapath

.PHONY: unit-datapath

unit-datapath:
	mkdir -p $(DATAPATH_BUILD)
	verilator --binary --timing --assert -j 0 --timescale 1ns/1ps \
		-CFLAGS -O1 --top-module tb_datapath --Mdir $(DATAPATH_BUILD)/obj -o tb_datapath \
		$(DATAPATH_SOURCES)
	for seed in $(DATAPATH_SEEDS); do \
		$(DATAPATH_BUILD)/obj/tb_datapath +seed=$$seed > $(DATAPATH_BUILD)/seed$$seed.log 2>&1; \
		status=$$?; tail -n 4 $(DATAPATH_BUILD)/seed$$seed.log; \
		if [ $$status -ne 0 ] || ! grep -q "datapath PASS" $(DATAPATH_BUILD)/seed$$seed.log; then exit 1; fi; \
	done
