ROOT ?= $(abspath .)

NLU_SEQ_BUILD := $(ROOT)/build/nlu/seq
NLU_SEQ_RUNS ?= walk:1 walk:2 walk:3 shapes:1 chain:1 chain:2 error:1 error:2 abort:1 abort:2 error_abort:1 error_abort:2 write_error:1 write_error:2 perf:1 b2b:1 perf_wide:1 fill_ahead:1 fill_ahead:2 own_tables:1 own_tables:2

NLU_SEQ_SOURCES := \
	-F $(ROOT)/rtl/pkg/pkg.f \
	-F $(ROOT)/rtl/if/if.f \
	-F $(ROOT)/rtl/lib/lib.f \
	-F $(ROOT)/rtl/nlu/pkg/pkg.f \
	-F $(ROOT)/rtl/nlu/if/if.f \
	-F $(ROOT)/rtl/nlu/seq/seq.f \
	$(ROOT)/rtl/chk/gw_fifo_chk.sv \
	$(ROOT)/rtl/nlu/chk/gw_nlu_seq_chk.sv \
	$(ROOT)/dv/nlu/unit/seq/tb_nlu_seq.sv

UNIT_TESTS += unit-nlu-seq

.PHONY: unit-nlu-seq

unit-nlu-seq:
	mkdir -p $(NLU_SEQ_BUILD)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 -j 2 \
	  --x-assign unique --x-initial unique \
	  --top-module tb_nlu_seq -Mdir $(NLU_SEQ_BUILD)/obj -I$(ROOT)/dv/nlu/unit/seq \
	  $(NLU_SEQ_SOURCES) -o tb_nlu_seq > $(NLU_SEQ_BUILD)/build.log 2>&1 \
	  || (cat $(NLU_SEQ_BUILD)/build.log; exit 1)
	status=0; for run in $(NLU_SEQ_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; \
	  $(NLU_SEQ_BUILD)/obj/tb_nlu_seq +test=$$test +seed=$$seed \
	    +verilator+rand+reset+2 +verilator+seed+$$seed > $(NLU_SEQ_BUILD)/$$test.$$seed.log 2>&1; \
	  grep -E '^(PASS|FAIL|perf)' $(NLU_SEQ_BUILD)/$$test.$$seed.log; \
	  if ! grep -q '^PASS' $(NLU_SEQ_BUILD)/$$test.$$seed.log; then \
	    if grep -q "^nlu_seq_$$test " $(ROOT)/dv/known_failures.txt; then echo "known failure nlu_seq_$$test"; \
	    else status=1; fi; \
	  fi; \
	done; exit $$status
