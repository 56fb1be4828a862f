ROOT ?= $(abspath .)

NLU_OUT_BUILD := $(ROOT)/build/nlu/out
NLU_OUT_SEEDS ?= 1 2 3 4 5 6
NLU_OUT_RATIO ?= -F $(ROOT)/rtl/nlu/eval/eval.f

NLU_OUT_SOURCES := \
	-F $(ROOT)/rtl/pkg/pkg.f \
	-F $(ROOT)/rtl/if/if.f \
	-F $(ROOT)/rtl/lib/lib.f \
	-F $(ROOT)/rtl/nlu/pkg/pkg.f \
	-F $(ROOT)/rtl/nlu/if/if.f \
	$(NLU_OUT_RATIO) \
	-F $(ROOT)/rtl/nlu/out/out.f \
	$(ROOT)/rtl/nlu/chk/gw_nlu_out_chk.sv \
	$(ROOT)/dv/nlu/unit/out/tb_nlu_out.sv

UNIT_TESTS += unit-nlu-out

.PHONY: unit-nlu-out

# the seeds run for seconds each, so the C++ is compiled at -O0 to shorten the build
unit-nlu-out:
	mkdir -p $(NLU_OUT_BUILD)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 -CFLAGS -O0 \
	  --top-module tb_nlu_out -Mdir $(NLU_OUT_BUILD)/obj $(NLU_OUT_SOURCES) -o tb_nlu_out \
	  > $(NLU_OUT_BUILD)/build.log 2>&1 || (cat $(NLU_OUT_BUILD)/build.log; exit 1)
	set -e; for seed in $(NLU_OUT_SEEDS); do \
	  $(NLU_OUT_BUILD)/obj/tb_nlu_out +seed=$$seed 2>&1 | tee $(NLU_OUT_BUILD)/seed$$seed.log \
	    | grep -E '^(PASS|FAIL|ERROR|coverage|retired)' | head -60; \
	  grep -q '^PASS' $(NLU_OUT_BUILD)/seed$$seed.log; \
	done
