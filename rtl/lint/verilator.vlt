// Lint waivers
`verilator_config

// Every module includes all shared localparams and uses only some of them.
// A file waiver is matched against the including module file, so this
// one names the shared LR_ prefix instead of the include files.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'LR_*"

// The synchronizer register drives the reset net by design, which is the
// one place a flop output feeds asynchronous resets.
lint_off -rule SYNCASYNCNET -file "*rtl/common/lr_rst_sync.v"

// A RAM narrower than its macros leaves the padding columns of the macro
// read data unconnected.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/lr_spram.v" -match "Bits of signal are not used: 'tile_rdata'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/lr_tpram.v" -match "Bits of signal are not used: 'tile_rdata'*"

// lr_arb takes NALLOC with the common unit parameter list and does not use it.
lint_off -rule UNUSEDPARAM -file "*rtl/arb/lr_arb.v" -match "Parameter is not used: 'NALLOC'*"
