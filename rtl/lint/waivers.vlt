// =============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// Assertions sample rst_ni in disable iff, which Verilator counts as a
// synchronous use of an asynchronous reset. No logic does this.
lint_off -rule SYNCASYNCNET

// The package holds constants and types for both variants and every unit,
// so each build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*dy_pkg.sv"
