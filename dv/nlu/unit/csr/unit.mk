ROOT ?= .

NLU_CSR_BUILD := $(ROOT)/build/nlu/csr
NLU_CSR_SEED ?= 1
NLU_CSR_SOURCES := \
	+incdir+$(ROOT)/dv/unit/csr \
	-F $(ROOT)/rtl/pkg/pkg.f \
	$(ROOT)/rtl/if/gw_apb_if.sv \
	$(ROOT)/rtl/lib/gw_fifo.sv \
	-F $(ROOT)/rtl/nlu/pkg/pkg.f \
	$(ROOT)/rtl/nlu/if/gw_nlu_desc_if.sv \
	-F $(ROOT)/rtl/nlu/csr/csr.f \
	$(ROOT)/rtl/chk/gw_fifo_chk.sv \
	$(ROOT)/rtl/chk/gw_csr_apb_chk.sv \
	$(ROOT)/rtl/chk/gw_csr_queue_chk.sv \
	$(ROOT)/rtl/chk/gw_csr_status_chk.sv \
	$(ROOT)/rtl/chk/gw_csr_order_chk.sv \
	$(ROOT)/rtl/nlu/chk/gw_nlu_csr_chk.sv \
	$(ROOT)/dv/nlu/unit/csr/tb_gw_nlu_csr.sv

UNIT_TESTS += unit-nlu-csr

.PHONY: unit-nlu-csr

# Verilator inlines every call of the test tasks, and the C++ took minutes to build at -Os for
# a run of seconds, so it is compiled at -O0.
unit-nlu-csr:
	mkdir -p $(NLU_CSR_BUILD)
	verilator --binary --timing --assert -j 2 --timescale 1ns/1ps -CFLAGS -O0 \
		-Wno-fatal -Wno-lint -Wno-style \
		--top-module tb_gw_nlu_csr -Mdir $(NLU_CSR_BUILD)/obj -o tb_gw_nlu_csr $(NLU_CSR_SOURCES) \
		> $(NLU_CSR_BUILD)/build.log 2>&1 || (tail -40 $(NLU_CSR_BUILD)/build.log; exit 1)
	$(NLU_CSR_BUILD)/obj/tb_gw_nlu_csr +verilator+seed+$(NLU_CSR_SEED) | tee $(NLU_CSR_BUILD)/run.log
	grep -q '^PASS' $(NLU_CSR_BUILD)/run.log
