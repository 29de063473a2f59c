`verilator_config
// Coverage counts the RTL only, so the testbench and the checkers are not instrumented.
coverage_off -file "*dv/*"
