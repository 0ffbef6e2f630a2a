`verilator_config
// Coverage configuration of the test builds (scripts/run_tests.py --coverage; chapter "Build and
// check flow", make coverage). Line and branch coverage is collected for the RTL only: the
// testbench, the reference model, the agents, the bound checkers and the coverage collectors
// under dv/ get no line or branch counters (they would slow every seed and are not measured).
// The covergroups of dv/ are user coverage (--coverage-user), which this rule does not turn off.
coverage_off -file "dv/*"
