`verilator_config

// the package holds constants shared by every build, and not every build uses all of them.
// The nonlinear unit's file list reaches the engine's files through rtl/nlu/.., so the engine's
// patterns here start at the folder above the file.
lint_off -rule UNUSEDPARAM -file "*/pkg/gw_pkg.sv"

// field checks read only the fields they judge, so the other bits of their arguments are unused
lint_off -rule UNUSEDSIGNAL -file "*/pkg/gw_pkg.sv"

// every burst uses ID 0, so the returned IDs carry nothing to check
lint_off -rule UNUSEDSIGNAL -file "*/if/gw_axi_if.sv" -match "*'bid'*"
lint_off -rule UNUSEDSIGNAL -file "*/if/gw_axi_if.sv" -match "*'rid'*"

// errors are charged by layer alone, and the direction is kept for waveform debug
lint_off -rule UNUSEDSIGNAL -file "*/if/gw_dma_ctl_if.sv" -match "*'err_write'*"

// checker history that must be known at time zero; checkers are simulation-only and never synthesized
lint_off -rule PROCASSINIT -file "*rtl/chk/*"

// the nonlinear unit's package holds constants shared by all its units
lint_off -rule UNUSEDPARAM -file "*rtl/nlu/pkg/gw_nlu_pkg.sv"

// gw_nlu_seq counts retirements by descriptor, so the retired pass is read only by the checkers
lint_off -rule UNUSEDSIGNAL -file "*rtl/nlu/if/gw_nlu_retire_if.sv" -match "*'pass'*"
