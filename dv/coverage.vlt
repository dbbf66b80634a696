`verilator_config
// Coverage build, counters in the RTL only

// Testbenches and bound checkers are not design code, and their counters would slow every test.
// Their cover properties are still counted, because coverage_off stops line and branch counters only.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*/tb_*"
coverage_off -file "*rtl/check/*"
