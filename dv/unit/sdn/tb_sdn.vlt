`verilator_config

// The shootdown unit alone leaves most of the shared package constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/dkt_pkg.sv"

// Testbench helpers take whole structs and read only part of them.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/sdn/tb_sdn.sv"
