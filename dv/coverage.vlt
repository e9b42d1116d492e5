`verilator_config
// Coverage counts the RTL only, so the testbench is built without counters
coverage_off -file "*dv/*"
