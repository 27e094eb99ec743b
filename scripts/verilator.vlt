// Lint waivers

`verilator_config

// The assertion macros sample the asynchronous reset in disable iff, which
// lint reports as a synchronous use of that reset.
lint_off -rule SYNCASYNCNET

// The package holds constants for every unit, and each build and each unit
// lint uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
