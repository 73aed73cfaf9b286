`verilator_config

// The unit testbench elaborates the context tables alone, which use only
// part of the shared package.
lint_off -rule UNUSEDPARAM -file "*/dkt_pkg.sv"
