ROOT ?= $(CURDIR)
NLU_DP_BUILD := $(ROOT)/build/nlu/datapath
NLU_DP_SRC := $(ROOT)/dv/nlu/unit/datapath
NLU_DP_SEEDS ?= 1 2 3

UNIT_TESTS += unit-nlu-datapath

.PHONY: unit-nlu-datapath

# the seeds run for seconds each, so the C++ is compiled at -O0 to shorten the build
unit-nlu-datapath:
	mkdir -p $(NLU_DP_BUILD)
	cd $(ROOT) && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 -CFLAGS -O0 \
	  --build-jobs 2 --top-module tb_nlu_datapath -Mdir $(NLU_DP_BUILD)/obj -o Vtb_nlu_datapath \
	  rtl/pkg/gw_pkg.sv rtl/if/gw_fill_if.sv rtl/lib/gw_fifo.sv rtl/lib/gw_ram_rf.sv \
	  -F rtl/nlu/pkg/pkg.f -F rtl/nlu/if/if.f -F rtl/nlu/table/table.f -F rtl/nlu/reduce/reduce.f \
	  rtl/chk/gw_fifo_chk.sv rtl/nlu/chk/gw_nlu_table_chk.sv rtl/nlu/chk/gw_nlu_reduce_chk.sv \
	  $(NLU_DP_SRC)/tb_nlu_datapath.sv > $(NLU_DP_BUILD)/build.log 2>&1 \
	  || (tail -40 $(NLU_DP_BUILD)/build.log; exit 1)
	set -e; for seed in $(NLU_DP_SEEDS); do \
	  $(NLU_DP_BUILD)/obj/Vtb_nlu_datapath +seed=$$seed +tables=$(NLU_DP_SRC)/tables.hex 2>&1 | tee $(NLU_DP_BUILD)/seed$$seed.log; \
	  grep -q '^PASS' $(NLU_DP_BUILD)/seed$$seed.log; \
	done
