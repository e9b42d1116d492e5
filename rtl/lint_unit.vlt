`verilator_config
// A unit linted as its own top uses only part of the shared packages
lint_off -rule UNUSEDPARAM -file "*rtl/lc_*pkg.sv"
