// Coverage scope and cover point waivers

`verilator_config

// Only the RTL is measured, so the testbenches and macro models carry no
// coverage counters.
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/models/*"
coverage_off -file "*dv/formal/*"

// Leave the package out. Its functions get line points only in the ingress
// bench, which is built with --public-flat-rw and calls none of them, so their
// lines would count as missed. No other bench gives them line points.
coverage_off -file "*rtl/pkg/*"

// The cover modules read a few fields of whole structs.
lint_off -rule UNUSEDSIGNAL -file "*dv/cover/*"
