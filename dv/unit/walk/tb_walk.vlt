`verilator_config

// The walker unit alone leaves most of the shared package constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/dkt_pkg.sv"
