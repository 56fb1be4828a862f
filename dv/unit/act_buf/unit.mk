ROOT ?= $(abspath .)

ACT_BUF_BUILD := $(ROOT)/build/act_buf
ACT_BUF_SEEDS ?= 1 2

UNIT_TESTS += unit-act_buf

.PHONY: unit-act_buf

unit-act_buf:
	mkdir -p $(ACT_BUF_BUILD)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --build-jobs 4 \
	  --x-assign unique --x-initial unique \
	  --Mdir $(ACT_BUF_BUILD)/obj --top-module tb_act_buf -o tb_act_buf \
	  -F $(ROOT)/rtl/pkg/pkg.f -F $(ROOT)/rtl/if/if.f -F $(ROOT)/rtl/lib/lib.f \
	  -F $(ROOT)/rtl/act_buf/act_buf.f $(ROOT)/rtl/chk/gw_fifo_chk.sv \
	  $(ROOT)/rtl/chk/gw_act_buf_chk.sv $(ROOT)/dv/unit/act_buf/tb_act_buf.sv
	set -e; for seed in $(ACT_BUF_SEEDS); do \
	  $(ACT_BUF_BUILD)/obj/tb_act_buf +seed=$$seed +verilator+rand+reset+2 \
	    +verilator+seed+$$seed 2>&1 | tee $(ACT_BUF_BUILD)/seed$$seed.log; \
	  grep -q '^PASS' $(ACT_BUF_BUILD)/seed$$seed.log; \
	done
