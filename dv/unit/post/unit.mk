ROOT ?= $(abspath .)

POST_BUILD := $(ROOT)/build/acc_post/post
POST_SEEDS ?= 1 2 3

UNIT_TESTS += unit-post

.PHONY: unit-post

unit-post:
	mkdir -p $(POST_BUILD)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --build-jobs 4 \
	  --Mdir $(POST_BUILD) --top-module tb_post -o tb_post \
	  -F $(ROOT)/rtl/pkg/pkg.f -F $(ROOT)/rtl/if/if.f -F $(ROOT)/rtl/lib/lib.f \
	  -F $(ROOT)/rtl/post/post.f $(ROOT)/rtl/chk/gw_post_chk.sv \
	  $(ROOT)/dv/unit/post/tb_post.sv
	set -e; for seed in $(POST_SEEDS); do \
	  $(POST_BUILD)/tb_post +seed=$$seed 2>&1 | tee $(POST_BUILD)/seed$$seed.log; \
	  grep -q '^PASS' $(POST_BUILD)/seed$$seed.log; \
	done
