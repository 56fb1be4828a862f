[tasks]
read
read_squash
write
write_squash
write_strobes
write_bytes
ar_page
read_count
write_count
read_reach
write_reach
across_reach

[options]
# traces come from yosys sim, because smtbmc cannot load a witness onto the split nets
vcd_sim on
read: mode bmc
read: depth 11
read_squash: mode bmc
read_squash: depth 12
write: mode bmc
write: depth 14
write_squash: mode bmc
write_squash: depth 14
# the strobe and byte checks stop at 12 steps, which still hold the last W beat of a merged
# request across banks (step 11), because each further step of theirs takes minutes
write_strobes: mode bmc
write_strobes: depth 12
write_bytes: mode bmc
write_bytes: depth 12
ar_page: mode prove
read_count: mode prove
write_count: mode prove
read_reach: mode cover
read_reach: depth 11
write_reach: mode cover
write_reach: depth 12
across_reach: mode cover
across_reach: depth 14

[engines]
read: abc bmc3
read_squash: abc bmc3
write: abc bmc3
write_squash: abc bmc3
write_strobes: abc bmc3
write_bytes: abc bmc3
ar_page: abc pdr
read_count: abc pdr
write_count: abc pdr
read_reach: smtbmc yices
write_reach: smtbmc yices
across_reach: smtbmc yices

[script]
read: read_slang -DFORMAL -DGW_FV_READ -DGW_FV_READ_ONLY -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/dma/dma.f formal/gw_dma_fv.sv --top gw_dma_fv
read_squash: read_slang -DFORMAL -DGW_FV_READ -DGW_FV_READ_ONLY -DGW_FV_SQUASH -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/dma/dma.f formal/gw_dma_fv.sv --top gw_dma_fv
write: read_slang -DFORMAL -DGW_FV_WRITE -DGW_FV_WRITE_ONLY -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/dma/dma.f formal/gw_dma_fv.sv --top gw_dma_fv
write_squash: read_slang -DFORMAL -DGW_FV_WRITE -DGW_FV_WRITE_ONLY -DGW_FV_SQUASH -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/dma/dma.f formal/gw_dma_fv.sv --top gw_dma_fv
write_strobes: read_slang -DFORMAL -DGW_FV_WRITE_STROBES -DGW_FV_WRITE_ONLY -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/dma/dma.f formal/gw_dma_fv.sv --top gw_dma_fv
write_bytes: read_slang -DFORMAL -DGW_FV_WRITE_BYTES -DGW_FV_WRITE_ONLY -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/dma/dma.f formal/gw_dma_fv.sv --top gw_dma_fv
ar_page: read_slang -DFORMAL -DGW_FV_AR_PAGE -DGW_FV_SQUASH -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/dma/dma.f formal/gw_dma_fv.sv --top gw_dma_fv
read_count: read_slang -DFORMAL -DGW_FV_READ_COUNT -DGW_FV_READ_ONLY -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/dma/dma.f formal/gw_dma_fv.sv --top gw_dma_fv
write_count: read_slang -DFORMAL -DGW_FV_WRITE_COUNT -DGW_FV_SQUASH -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/dma/dma.f formal/gw_dma_fv.sv --top gw_dma_fv
read_reach: read_slang -DFORMAL -DGW_FV_REACH_READ -DGW_FV_READ_ONLY -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/dma/dma.f formal/gw_dma_fv.sv --top gw_dma_fv
write_reach: read_slang -DFORMAL -DGW_FV_REACH_WRITE -DGW_FV_WRITE_ONLY -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/dma/dma.f formal/gw_dma_fv.sv --top gw_dma_fv
across_reach: read_slang -DFORMAL -DGW_FV_REACH_ACROSS -DGW_FV_WRITE_ONLY -F rtl/pkg/pkg.f -F rtl/if/if.f -F rtl/lib/lib.f -F rtl/dma/dma.f formal/gw_dma_fv.sv --top gw_dma_fv
prep -flatten -top gw_dma_fv
memory_map
opt -fast

# Only the cone of the checks is kept. Unused payload bits of the queues would otherwise stay
# in the model, because a queue word is one memory cell, and slow every step of the solver.
splitcells
splitnets
select -set cone t:$check %ci*
select @cone %n
delete
select -clear
opt_clean
opt -fast

[files]
rtl ../rtl
formal/gw_dma_fv.sv gw_dma_fv.sv
