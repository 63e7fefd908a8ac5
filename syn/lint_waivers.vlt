`verilator_config

// Package constants that only the testbenches use
lint_off -rule UNUSEDPARAM -file "*rtl/hfh_pkg.sv"
