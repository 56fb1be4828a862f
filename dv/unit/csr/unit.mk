ROOT ?= .

CSR_BUILD := $(ROOT)/build/csr
CSR_SEED ?= 1
CSR_SOURCES := \
	+incdir+$(ROOT)/dv/unit/csr \
	-F $(ROOT)/rtl/pkg/pkg.f \
	$(ROOT)/rtl/if/gw_apb_if.sv \
	$(ROOT)/rtl/if/gw_desc_if.sv \
	$(ROOT)/rtl/lib/gw_fifo.sv \
	-F $(ROOT)/rtl/csr/csr.f \
	$(ROOT)/rtl/chk/gw_fifo_chk.sv \
	$(ROOT)/rtl/chk/gw_csr_apb_chk.sv \
	$(ROOT)/rtl/chk/gw_csr_queue_chk.sv \
	$(ROOT)/rtl/chk/gw_csr_status_chk.sv \
	$(ROOT)/rtl/chk/gw_csr_order_chk.sv \
	$(ROOT)/rtl/chk/gw_csr_chk.sv \
	$(ROOT)/dv/unit/csr/tb_gw_csr.sv

UNIT_TESTS += unit-csr

.PHONY: unit-csr
unit-csr:
	mkdir -p $(CSR_BUILD)
	verilator --binary --timing --assert -j 2 --timescale 1ns/1ps \
		-Wno-fatal -Wno-lint -Wno-style \
		--top-module tb_gw_csr -Mdir $(CSR_BUILD)/obj -o tb_gw_csr $(CSR_SOURCES) \
		> $(CSR_BUILD)/build.log 2>&1 || (tail -40 $(CSR_BUILD)/build.log; exit 1)
	$(CSR_BUILD)/obj/tb_gw_csr +verilator+seed+$(CSR_SEED) | tee $(CSR_BUILD)/run.log
	grep -q '^PASS' $(CSR_BUILD)/run.log
