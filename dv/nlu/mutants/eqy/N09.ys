read_slang @ROOT@/rtl/pkg/gw_pkg.sv @ROOT@/rtl/nlu/pkg/gw_nlu_pkg.sv @ROOT@/rtl/nlu/seq/gw_nlu_seq_pkg.sv @ROOT@/rtl/nlu/seq/gw_nlu_seq_cursor.sv gold.sv --top gw_nlu_seq_walk
prep -flatten -top gw_nlu_seq_walk
rename gw_nlu_seq_walk gold
design -stash gold
read_slang @ROOT@/rtl/pkg/gw_pkg.sv @ROOT@/rtl/nlu/pkg/gw_nlu_pkg.sv @ROOT@/rtl/nlu/seq/gw_nlu_seq_pkg.sv @ROOT@/rtl/nlu/seq/gw_nlu_seq_cursor.sv gate.sv --top gw_nlu_seq_walk
prep -flatten -top gw_nlu_seq_walk
rename gw_nlu_seq_walk gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_status -assert
