read_slang @ROOT@/rtl/pkg/gw_pkg.sv @ROOT@/rtl/pe_array/gw_pe_csa.sv gold.sv @ROOT@/dv/mutants/eqy/M31_trees.sv --top gw_pe_trees_eqy
prep -flatten -top gw_pe_trees_eqy
rename gw_pe_trees_eqy gold
design -stash gold
read_slang @ROOT@/rtl/pkg/gw_pkg.sv @ROOT@/rtl/pe_array/gw_pe_csa.sv gate.sv @ROOT@/dv/mutants/eqy/M31_trees.sv --top gw_pe_trees_eqy
prep -flatten -top gw_pe_trees_eqy
rename gw_pe_trees_eqy gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_status -assert
