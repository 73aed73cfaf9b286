`verilator_config

// The scheduler alone leaves most of the shared package constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/dkt_pkg.sv"

// Testbench helpers take int indices and whole miss structs and read only part of them.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/wsched/tb_wsched.sv"
