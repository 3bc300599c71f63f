`verilator_config

// Package constants are shared by every unit and both builds, so each build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDPARAM -file "*rtl/lib/hdc_ram_pkg.sv"

// The assertion macros sample the reset in disable iff, which Verilator counts as a synchronous use of an
// asynchronous reset. Reset itself is only used asynchronously.
lint_off -rule SYNCASYNCNET -file "*rtl/lib/hdc_rst_sync.sv"
lint_off -rule SYNCASYNCNET -file "*rtl/top/hdc_top.sv"

// Inputs of the units that are not yet present at the top level; listed in the README's known issues.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/hdc_top.sv"

// Package functions take the whole configuration or register struct and read only the fields they need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*"
