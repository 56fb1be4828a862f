FORMAL_MK := $(abspath $(lastword $(MAKEFILE_LIST)))
ROOT ?= $(abspath $(dir $(FORMAL_MK))/..)
FORMAL_SRC := $(ROOT)/formal
FORMAL_BUILD := $(ROOT)/build/formal
FORMAL_JOBS ?= 6
FORMAL_MAKE_JOBS ?= 5
SIM_CYCLES ?= 50000
export TMPDIR := /tmp

DMA_TASKS := read read_squash write write_squash write_strobes write_bytes ar_page read_count write_count \
  read_reach write_reach across_reach
CSR_TASKS := order registers reach

VLT_FLAGS := --binary --timing --assert -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -O1 \
  --top-module gw_sim_fv -Mdir obj -o Vsim
CSR_SHARED := $(addprefix $(ROOT)/rtl/csr/,gw_csr_pkg.sv gw_csr_apb.sv gw_csr_queue.sv gw_csr_status.sv) \
  $(addprefix $(ROOT)/rtl/chk/,gw_csr_apb_chk.sv gw_csr_queue_chk.sv gw_csr_status_chk.sv gw_csr_order_chk.sv)
VLT_PKG := -F $(ROOT)/rtl/pkg/pkg.f -F $(ROOT)/rtl/if/if.f -F $(ROOT)/rtl/lib/lib.f \
  $(ROOT)/rtl/chk/gw_fifo_chk.sv

.PHONY: formal formal-dma formal-csr formal-sim formal-sim-dma formal-sim-dma-squash formal-sim-csr

include $(FORMAL_SRC)/nlu/nlu.mk

# The sby runs and the harness simulations go in parallel to stay within the CI budget. sby
# exits nonzero on a failed, errored or undecided task, and on a cover task whose scenario is
# not reached within its depth, and the recipe fails if any run does. MAKEFLAGS is cleared for
# sby, which would otherwise take its task slots from this make.
formal:
	mkdir -p $(FORMAL_BUILD)
	$(MAKE) -f $(FORMAL_MK) ROOT=$(ROOT) -j$(FORMAL_MAKE_JOBS) formal-dma formal-csr formal-sim formal-nlu

formal-dma:
	mkdir -p $(FORMAL_BUILD)
	cd $(FORMAL_SRC) && MAKEFLAGS= sby -f -j $(FORMAL_JOBS) --prefix $(FORMAL_BUILD)/dma gw_dma.sby $(DMA_TASKS) \
	  > $(FORMAL_BUILD)/dma.log 2>&1 || (grep -E "summary|DONE" $(FORMAL_BUILD)/dma.log; exit 1)
	grep -E "DONE" $(FORMAL_BUILD)/dma.log

formal-csr:
	mkdir -p $(FORMAL_BUILD)
	cd $(FORMAL_SRC) && MAKEFLAGS= sby -f -j $(FORMAL_JOBS) --prefix $(FORMAL_BUILD)/csr gw_csr.sby $(CSR_TASKS) \
	  > $(FORMAL_BUILD)/csr.log 2>&1 || (grep -E "summary|DONE" $(FORMAL_BUILD)/csr.log; exit 1)
	grep -E "DONE" $(FORMAL_BUILD)/csr.log

# the same properties as concurrent assertions, on random runs of each harness. The Verilator
# exit code is lost in the pipe to tee, so errors printed after the last cycle are found in the log.
formal-sim: formal-sim-dma formal-sim-dma-squash formal-sim-csr

formal-sim-dma:
	mkdir -p $(FORMAL_BUILD)/sim_dma
	cd $(FORMAL_BUILD)/sim_dma && verilator $(VLT_FLAGS) -DGW_FV_TOP=gw_dma_fv $(VLT_PKG) \
	  -F $(ROOT)/rtl/dma/dma.f $(ROOT)/rtl/chk/gw_dma_chk.sv \
	  $(FORMAL_SRC)/gw_dma_fv.sv $(FORMAL_SRC)/gw_sim_fv.sv > build.log 2>&1 \
	  || (tail -40 build.log; exit 1)
	cd $(FORMAL_BUILD)/sim_dma && ./obj/Vsim +cycles=$(SIM_CYCLES) +seed=1 | tee run.log
	grep -q "harness simulation done" $(FORMAL_BUILD)/sim_dma/run.log
	! grep -q "%Error" $(FORMAL_BUILD)/sim_dma/run.log

formal-sim-dma-squash:
	mkdir -p $(FORMAL_BUILD)/sim_dma_squash
	cd $(FORMAL_BUILD)/sim_dma_squash && verilator $(VLT_FLAGS) -DGW_FV_TOP=gw_dma_fv \
	  -DGW_FV_SQUASH $(VLT_PKG) -F $(ROOT)/rtl/dma/dma.f $(ROOT)/rtl/chk/gw_dma_chk.sv \
	  $(FORMAL_SRC)/gw_dma_fv.sv $(FORMAL_SRC)/gw_sim_fv.sv > build.log 2>&1 \
	  || (tail -40 build.log; exit 1)
	cd $(FORMAL_BUILD)/sim_dma_squash && ./obj/Vsim +cycles=$(SIM_CYCLES) +seed=2 | tee run.log
	grep -q "harness simulation done" $(FORMAL_BUILD)/sim_dma_squash/run.log
	! grep -q "%Error" $(FORMAL_BUILD)/sim_dma_squash/run.log

formal-sim-csr:
	mkdir -p $(FORMAL_BUILD)/sim_csr
	cd $(FORMAL_BUILD)/sim_csr && verilator $(VLT_FLAGS) -DGW_FV_TOP=gw_csr_fv +incdir+$(FORMAL_SRC) $(VLT_PKG) \
	  $(CSR_SHARED) $(ROOT)/rtl/csr/gw_csr.sv $(ROOT)/rtl/chk/gw_csr_chk.sv \
	  $(FORMAL_SRC)/gw_csr_check_fv.sv $(FORMAL_SRC)/gw_csr_fv.sv $(FORMAL_SRC)/gw_sim_fv.sv \
	  > build.log 2>&1 || (tail -40 build.log; exit 1)
	cd $(FORMAL_BUILD)/sim_csr && ./obj/Vsim +cycles=$(SIM_CYCLES) +seed=3 | tee run.log
	grep -q "harness simulation done" $(FORMAL_BUILD)/sim_csr/run.log
	! grep -q "%Error" $(FORMAL_BUILD)/sim_csr/run.log
