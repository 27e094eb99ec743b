// Coverage scope and cover point waivers

`verilator_config

// Only the RTL is measured, so the testbenches and macro models carry no
// coverage counters.
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/models/*"
coverage_off -file "*dv/formal/*"

// The cover modules read a few fields of whole structs.
lint_off -rule UNUSEDSIGNAL -file "*dv/cover/*"
