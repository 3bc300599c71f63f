`verilator_config

// Package constants are shared by every unit and both builds, so each build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDPARAM -file "*rtl/lib/hdc_ram_pkg.sv"

// The assertion macros sample the reset in disable iff, which Verilator counts as a synchronous use of an
// asynchronous reset. Reset itself is only used asynchronously.
lint_off -rule SYNCASYNCNET -file "*rtl/*" -match "*rst_n*"
lint_off -rule SYNCASYNCNET -file "*rtl/lib/hdc_rst_sync.sv"

// The simulation models fill a row from whole 32-bit words of the hook's seeded pattern.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/hdc_ram_*.sv" -match "*pattern*"

// Package functions take the whole configuration or register struct and read only the fields they need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*"
