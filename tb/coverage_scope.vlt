`verilator_config
// make coverage counts the RTL of rtl/ only: the benches, models and
// monitors get no line, branch, toggle or expression counters, which keeps
// the test builds and runs lean. The cover points of the test plans (cover
// property statements in tb/) are user coverage and are kept.
coverage_off -file "*tb/*"
