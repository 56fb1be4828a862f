[tasks]
order
reach

[options]
order: mode bmc
order: depth 24
reach: mode cover
reach: depth 24

[engines]
order: abc bmc3
reach: smtbmc yices

[script]
order: read_slang -DFORMAL -DGW_FV_ENTRIES -DGW_FV_NARROW -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/nlu/pkg/pkg.f -F rtl/nlu/if/if.f rtl/csr/gw_csr_pkg.sv rtl/csr/gw_csr_apb.sv rtl/csr/gw_csr_queue.sv rtl/csr/gw_csr_status.sv rtl/nlu/csr/gw_nlu_csr.sv formal/nlu/gw_nlu_csr_check_fv.sv formal/nlu/gw_nlu_csr_fv.sv --top gw_nlu_csr_fv
reach: read_slang -DFORMAL -DGW_FV_REACH -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/nlu/pkg/pkg.f -F rtl/nlu/if/if.f rtl/csr/gw_csr_pkg.sv rtl/csr/gw_csr_apb.sv rtl/csr/gw_csr_queue.sv rtl/csr/gw_csr_status.sv rtl/nlu/csr/gw_nlu_csr.sv formal/nlu/gw_nlu_csr_check_fv.sv formal/nlu/gw_nlu_csr_fv.sv --top gw_nlu_csr_fv
prep -flatten -top gw_nlu_csr_fv
memory_map
opt -fast

[files]
rtl ../../rtl
formal/nlu/gw_nlu_csr_fv.sv gw_nlu_csr_fv.sv
formal/nlu/gw_nlu_csr_check_fv.sv gw_nlu_csr_check_fv.sv
formal/nlu/gw_csr_fv_env.svh ../gw_csr_fv_env.svh
formal/nlu/gw_csr_fv_props.svh ../gw_csr_fv_props.svh
