NLU_FORMAL_SRC := $(FORMAL_SRC)/nlu
NLU_FORMAL_BUILD := $(FORMAL_BUILD)/nlu
NLU_CSR_TASKS := order reach

.PHONY: formal-nlu formal-nlu-csr formal-sim-nlu-csr

formal-nlu: formal-nlu-csr formal-sim-nlu-csr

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
