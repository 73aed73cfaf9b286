`verilator_config

// The 1G array alone leaves most of the shared package constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/dkt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/l2/dkt_l2_pkg.sv"
