ROOT ?= $(abspath .)

ACC_BUF_BUILD := $(ROOT)/build/acc_post/acc_buf
ACC_BUF_SEEDS ?= 1 2 3

UNIT_TESTS += unit-acc_buf

.PHONY: unit-acc_buf

unit-acc_buf:
	mkdir -p $(ACC_BUF_BUILD)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --build-jobs 4 \
	  --Mdir $(ACC_BUF_BUILD) --top-module tb_acc_buf -o tb_acc_buf \
	  -F $(ROOT)/rtl/pkg/pkg.f -F $(ROOT)/rtl/if/if.f -F $(ROOT)/rtl/lib/lib.f \
	  -F $(ROOT)/rtl/acc_buf/acc_buf.f $(ROOT)/rtl/chk/gw_acc_buf_chk.sv \
	  $(ROOT)/dv/unit/acc_buf/tb_acc_buf.sv
	set -e; for seed in $(ACC_BUF_SEEDS); do \
	  $(ACC_BUF_BUILD)/tb_acc_buf +seed=$$seed 2>&1 | tee $(ACC_BUF_BUILD)/seed$$seed.log; \
	  grep -q '^PASS' $(ACC_BUF_BUILD)/seed$$seed.log; \
	done
