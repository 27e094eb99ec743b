// Lint waivers

`verilator_config

// Testbenches drive and sample their reset in clocked code. The RTL needs no
// waiver here, because the assertion macros turn SYNCASYNCNET off around their
// disable iff alone.
lint_off -rule SYNCASYNCNET -file "*dv/*"

// The package holds constants for every unit, and each build and each unit
// lint uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
