[tasks]
order
reach_error
reach_abort

[options]
order: mode bmc
order: depth 22
reach_error: mode cover
reach_error: depth 22
reach_abort: mode cover
reach_abort: depth 22

[engines]
order: abc bmc3
reach_error: smtbmc yices
reach_abort: smtbmc yices

[script]
order: read_slang -DFORMAL -DGW_FV_SEQ_UNITS -DGW_FV_TOP=gw_nlu_drain_fv -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/nlu/pkg/pkg.f -F rtl/nlu/if/if.f rtl/csr/gw_csr_pkg.sv rtl/csr/gw_csr_apb.sv rtl/csr/gw_csr_queue.sv rtl/csr/gw_csr_status.sv rtl/nlu/csr/gw_nlu_csr.sv rtl/nlu/seq/gw_nlu_seq_pkg.sv rtl/nlu/seq/gw_nlu_seq_admit.sv rtl/nlu/seq/gw_nlu_seq_track.sv formal/nlu/gw_nlu_csr_check_fv.sv formal/nlu/gw_nlu_drain_fv.sv --top gw_nlu_drain_fv
reach_error: read_slang -DFORMAL -DGW_FV_SEQ_UNITS -DGW_FV_TOP=gw_nlu_drain_fv -DGW_FV_REACH -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/nlu/pkg/pkg.f -F rtl/nlu/if/if.f rtl/csr/gw_csr_pkg.sv rtl/csr/gw_csr_apb.sv rtl/csr/gw_csr_queue.sv rtl/csr/gw_csr_status.sv rtl/nlu/csr/gw_nlu_csr.sv rtl/nlu/seq/gw_nlu_seq_pkg.sv rtl/nlu/seq/gw_nlu_seq_admit.sv rtl/nlu/seq/gw_nlu_seq_track.sv formal/nlu/gw_nlu_csr_check_fv.sv formal/nlu/gw_nlu_drain_fv.sv --top gw_nlu_drain_fv
reach_abort: read_slang -DFORMAL -DGW_FV_SEQ_UNITS -DGW_FV_TOP=gw_nlu_drain_fv -DGW_FV_REACH -DGW_FV_REACH_ABORT -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/nlu/pkg/pkg.f -F rtl/nlu/if/if.f rtl/csr/gw_csr_pkg.sv rtl/csr/gw_csr_apb.sv rtl/csr/gw_csr_queue.sv rtl/csr/gw_csr_status.sv rtl/nlu/csr/gw_nlu_csr.sv rtl/nlu/seq/gw_nlu_seq_pkg.sv rtl/nlu/seq/gw_nlu_seq_admit.sv rtl/nlu/seq/gw_nlu_seq_track.sv formal/nlu/gw_nlu_csr_check_fv.sv formal/nlu/gw_nlu_drain_fv.sv --top gw_nlu_drain_fv
prep -flatten -top gw_nlu_drain_fv
memory_map
opt -fast

[files]
rtl ../../rtl
formal/nlu/gw_nlu_drain_fv.sv gw_nlu_drain_fv.sv
formal/nlu/gw_nlu_csr_check_fv.sv gw_nlu_csr_check_fv.sv
formal/nlu/gw_csr_fv_env.svh ../gw_csr_fv_env.svh
formal/nlu/gw_csr_fv_props.svh ../gw_csr_fv_props.svh
