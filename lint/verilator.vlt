`verilator_config

// Package constants are shared by every unit, and no single build reads all of them.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// The disable iff term of every assertion macro reads the reset, which Verilator counts as a
// synchronous use of a net that also resets flops asynchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'"
lint_off -rule SYNCASYNCNET -file "*" -match "*'presetn_i'"

// The last stage of a reset synchronizer is the released reset of its domain, and the stages
// also shift synchronously, so its own flops count as both uses.
lint_off -rule SYNCASYNCNET -file "*abt_rst_sync.sv" -match "*stage_q*"
