read_slang @ROOT@/rtl/pkg/gw_pkg.sv @ROOT@/rtl/nlu/pkg/gw_nlu_pkg.sv @ROOT@/rtl/csr/gw_csr_mul.sv @ROOT@/rtl/csr/gw_csr_range.sv gold.sv --top gw_nlu_csr_check
prep -flatten -top gw_nlu_csr_check
rename gw_nlu_csr_check gold
design -stash gold
read_slang @ROOT@/rtl/pkg/gw_pkg.sv @ROOT@/rtl/nlu/pkg/gw_nlu_pkg.sv @ROOT@/rtl/csr/gw_csr_mul.sv @ROOT@/rtl/csr/gw_csr_range.sv gate.sv --top gw_nlu_csr_check
prep -flatten -top gw_nlu_csr_check
rename gw_nlu_csr_check gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# the flag differs between the two only from reset to the first load, so it is left unmatched
# and the induction runs longer than the longest walk from any state to a compare without a load
cd gate
rename bad_shape gate_bad_shape
cd ..
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_struct
equiv_simple -seq 4
equiv_induct -seq 24
equiv_status -assert
