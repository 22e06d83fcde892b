// ============================================================================
// lint_waivers.vlt
// Lint waivers, each with its reason
// ============================================================================
`verilator_config

// Package constants serve software, tests and the other build
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// Each unit reads only its own fields of the shared configuration and sideband
lint_off -rule UNUSEDSIGNAL -file "*" -match "*Bits of signal are not used: 'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*" -match "*Bits of signal are not used: 'in_side'*"

// The reset synchronizer's output is the asynchronous reset of the block
lint_off -rule SYNCASYNCNET -file "*bmj_rst_sync.sv"

// Bound checkers sample reset in disable iff, which Verilator reads as a synchronous use
lint_off -rule SYNCASYNCNET -file "*_chk.sv"

// Lint names one synchronous use of each net and drops the warning when that
// use is waived, so the checkers keep nets of their own. Otherwise the
// checker waiver above would hide a synchronous reset in the design.
no_inline -module "bmj_*_chk"

// Checkers take whole sideband structs and read only the fields they check
lint_off -rule UNUSEDSIGNAL -file "*_chk.sv"
