`verilator_config

// The walk caches alone leave most of the shared package constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/dkt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/wc/dkt_gtlb_pkg.sv"

// The bank alone leaves the l2 lookup collector and probe ring constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/l2/dkt_l2_pkg.sv"
