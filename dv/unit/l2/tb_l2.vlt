`verilator_config

// The 1G array alone leaves most of the shared package constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/dkt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/l2/dkt_l2_pkg.sv"

// The collector test indexes its lookups with int variables, whose upper bits are never read.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/l2/tb_l2.sv"
