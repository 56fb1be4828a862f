NLU_FORMAL_SRC := $(FORMAL_SRC)/nlu
NLU_FORMAL_BUILD := $(FORMAL_BUILD)/nlu
NLU_CSR_TASKS := order reach
NLU_DRAIN_TASKS := order reach_error reach_abort
NLU_SEQ_TRACK := $(addprefix $(ROOT)/rtl/nlu/seq/,gw_nlu_seq_pkg.sv gw_nlu_seq_admit.sv gw_nlu_seq_track.sv)

# The drain harness's run must reach drains that are rare in random traffic, so it takes ten times
# the cycles of the other runs, about a second.
NLU_DRAIN_SIM_CYCLES ?= 500000

.PHONY: formal-nlu formal-nlu-csr formal-nlu-drain formal-sim-nlu-csr formal-sim-nlu-drain

formal-nlu: formal-nlu-csr formal-nlu-drain formal-sim-nlu-csr formal-sim-nlu-drain

# In-order completion of the nonlinear unit's descriptors through its register block. order is
# a bounded proof of 24 cycles, and reach fails unless the same 24 cycles reach two different
# descriptors pushed, handed over, completed and popped in order (step 18 when last run).
formal-nlu-csr:
	mkdir -p $(NLU_FORMAL_BUILD)
	cd $(NLU_FORMAL_SRC) && MAKEFLAGS= sby -f -j $(FORMAL_JOBS) --prefix $(NLU_FORMAL_BUILD)/csr gw_nlu_csr.sby \
	  $(NLU_CSR_TASKS) > $(NLU_FORMAL_BUILD)/csr.log 2>&1 || (grep -E "summary|DONE" $(NLU_FORMAL_BUILD)/csr.log; exit 1)
	grep -E "DONE" $(NLU_FORMAL_BUILD)/csr.log

formal-sim-nlu-csr:
	mkdir -p $(NLU_FORMAL_BUILD)/sim_csr
	cd $(NLU_FORMAL_BUILD)/sim_csr && verilator $(VLT_FLAGS) -DGW_FV_TOP=gw_nlu_csr_fv +incdir+$(FORMAL_SRC) $(VLT_PKG) \
	  -F $(ROOT)/rtl/nlu/pkg/pkg.f -F $(ROOT)/rtl/nlu/if/if.f $(CSR_SHARED) $(ROOT)/rtl/nlu/csr/gw_nlu_csr.sv \
	  $(ROOT)/rtl/nlu/chk/gw_nlu_csr_chk.sv $(NLU_FORMAL_SRC)/gw_nlu_csr_check_fv.sv \
	  $(NLU_FORMAL_SRC)/gw_nlu_csr_fv.sv $(FORMAL_SRC)/gw_sim_fv.sv > build.log 2>&1 \
	  || (tail -40 build.log; exit 1)
	cd $(NLU_FORMAL_BUILD)/sim_csr && ./obj/Vsim +cycles=$(SIM_CYCLES) +seed=4 | tee run.log
	grep -q "harness simulation done" $(NLU_FORMAL_BUILD)/sim_csr/run.log
	! grep -q "%Error" $(NLU_FORMAL_BUILD)/sim_csr/run.log

# Order and causes of the records of error and abort drains, through the register block and the
# admission and completion units of gw_nlu_seq, with the other units and gw_dma left as free
# inputs. order is a bounded proof of 22 cycles, the least depth at which the cover tasks reach
# their drains (steps 18 and 19 for reach_error and step 21 for reach_abort when last run).
formal-nlu-drain:
	mkdir -p $(NLU_FORMAL_BUILD)
	cd $(NLU_FORMAL_SRC) && MAKEFLAGS= sby -f -j $(FORMAL_JOBS) --prefix $(NLU_FORMAL_BUILD)/drain gw_nlu_drain.sby \
	  $(NLU_DRAIN_TASKS) > $(NLU_FORMAL_BUILD)/drain.log 2>&1 || (grep -E "summary|DONE" $(NLU_FORMAL_BUILD)/drain.log; exit 1)
	grep -E "DONE" $(NLU_FORMAL_BUILD)/drain.log

formal-sim-nlu-drain:
	mkdir -p $(NLU_FORMAL_BUILD)/sim_drain
	cd $(NLU_FORMAL_BUILD)/sim_drain && verilator $(VLT_FLAGS) -DGW_FV_TOP=gw_nlu_drain_fv -DGW_FV_SEQ_UNITS \
	  +incdir+$(FORMAL_SRC) $(VLT_PKG) -F $(ROOT)/rtl/nlu/pkg/pkg.f -F $(ROOT)/rtl/nlu/if/if.f $(CSR_SHARED) \
	  $(ROOT)/rtl/nlu/csr/gw_nlu_csr.sv $(NLU_SEQ_TRACK) $(ROOT)/rtl/nlu/chk/gw_nlu_csr_chk.sv \
	  $(NLU_FORMAL_SRC)/gw_nlu_csr_check_fv.sv $(NLU_FORMAL_SRC)/gw_nlu_drain_fv.sv $(FORMAL_SRC)/gw_sim_fv.sv \
	  > build.log 2>&1 || (tail -40 build.log; exit 1)
	cd $(NLU_FORMAL_BUILD)/sim_drain && ./obj/Vsim +cycles=$(NLU_DRAIN_SIM_CYCLES) +seed=5 | tee run.log
	grep -q "harness simulation done" $(NLU_FORMAL_BUILD)/sim_drain/run.log
	! grep -q "%Error" $(NLU_FORMAL_BUILD)/sim_drain/run.log
