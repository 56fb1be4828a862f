[tasks]
read
read_squash
write
write_squash
ar_page

[options]
read: mode bmc
read: depth 10
read_squash: mode bmc
read_squash: depth 12
write: mode bmc
write: depth 11
write_squash: mode bmc
write_squash: depth 12
ar_page: mode prove

[engines]
read: smtbmc yices
read_squash: smtbmc yices
write: smtbmc yices
write_squash: smtbmc yices
ar_page: abc pdr

[script]
read: read_slang -DFORMAL -DGW_FV_READ -DGW_FV_READ_ONLY -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/dma/dma.f formal/gw_dma_fv.sv --top gw_dma_fv
read_squash: read_slang -DFORMAL -DGW_FV_READ -DGW_FV_READ_ONLY -DGW_FV_SQUASH -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/dma/dma.f formal/gw_dma_fv.sv --top gw_dma_fv
write: read_slang -DFORMAL -DGW_FV_WRITE -DGW_FV_WRITE_ONLY -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/dma/dma.f formal/gw_dma_fv.sv --top gw_dma_fv
write_squash: read_slang -DFORMAL -DGW_FV_WRITE -DGW_FV_WRITE_ONLY -DGW_FV_SQUASH -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/dma/dma.f formal/gw_dma_fv.sv --top gw_dma_fv
ar_page: read_slang -DFORMAL -DGW_FV_AR_PAGE -DGW_FV_SQUASH -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/dma/dma.f formal/gw_dma_fv.sv --top gw_dma_fv
prep -flatten -top gw_dma_fv

[files]
rtl ../rtl
formal/gw_dma_fv.sv gw_dma_fv.sv
