ROOT ?= $(abspath .)

SEQ_BUILD := $(ROOT)/build/seq/unit
SEQ_BUILD_JOBS ?= 8
SEQ_TESTS ?= 0 2 3 4 9 10 11 12 13 14 15 16 20 21 22 23 24 25 26 27 28 29 30 31 32 33 34 35 36 37

SEQ_SOURCES := \
	-F $(ROOT)/rtl/pkg/pkg.f \
	-F $(ROOT)/rtl/if/if.f \
	-F $(ROOT)/rtl/lib/lib.f \
	-F $(ROOT)/rtl/seq/seq.f \
	$(ROOT)/rtl/chk/gw_fifo_chk.sv \
	$(ROOT)/rtl/chk/gw_seq_chk.sv \
	$(ROOT)/dv/unit/seq/tb_seq.sv

UNIT_TESTS += unit-seq

.PHONY: unit-seq

unit-seq:
	mkdir -p $(SEQ_BUILD)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 -j $(SEQ_BUILD_JOBS) \
	  --top-module tb_seq -Mdir $(SEQ_BUILD)/obj $(SEQ_SOURCES) -o tb_seq \
	  > $(SEQ_BUILD)/build.log 2>&1 || (cat $(SEQ_BUILD)/build.log; exit 1)
	set -e; for test in $(SEQ_TESTS); do \
	  $(SEQ_BUILD)/obj/tb_seq +test=$$test 2>&1 | tee $(SEQ_BUILD)/test$$test.log | grep -E '^(PASS|FAIL)'; \
	  grep -q '^PASS' $(SEQ_BUILD)/test$$test.log; \
	done
