[tasks]
order
registers
reach

[options]
order: mode bmc
order: depth 26
registers: mode bmc
registers: depth 20
reach: mode cover
reach: depth 20

[engines]
order: abc bmc3
registers: abc bmc3
reach: smtbmc yices

[script]
registers: read_slang -DFORMAL -DGW_FV_APB_READS -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f rtl/csr/gw_csr_pkg.sv rtl/csr/gw_csr_apb.sv rtl/csr/gw_csr_queue.sv rtl/csr/gw_csr_status.sv rtl/csr/gw_csr.sv formal/gw_csr_check_fv.sv formal/gw_csr_fv.sv --top gw_csr_fv
order: read_slang -DFORMAL -DGW_FV_NARROW -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f rtl/csr/gw_csr_pkg.sv rtl/csr/gw_csr_apb.sv rtl/csr/gw_csr_queue.sv rtl/csr/gw_csr_status.sv rtl/csr/gw_csr.sv formal/gw_csr_check_fv.sv formal/gw_csr_fv.sv --top gw_csr_fv
reach: read_slang -DFORMAL -DGW_FV_REACH -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f rtl/csr/gw_csr_pkg.sv rtl/csr/gw_csr_apb.sv rtl/csr/gw_csr_queue.sv rtl/csr/gw_csr_status.sv rtl/csr/gw_csr.sv formal/gw_csr_check_fv.sv formal/gw_csr_fv.sv --top gw_csr_fv
prep -flatten -top gw_csr_fv
memory_map
opt -fast

[files]
rtl ../rtl
formal/gw_csr_fv.sv gw_csr_fv.sv
formal/gw_csr_check_fv.sv gw_csr_check_fv.sv
formal/gw_csr_fv_env.svh gw_csr_fv_env.svh
formal/gw_csr_fv_props.svh gw_csr_fv_props.svh
