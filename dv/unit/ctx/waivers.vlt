`verilator_config

// The unit testbench elaborates the context tables alone, which use only
// part of the shared package.
lint_off -rule UNUSEDPARAM -file "*/dkt_pkg.sv"

// The scrubber takes its set types from the L2 and G-TLB packages, whose
// other constants serve units that this testbench leaves out.
lint_off -rule UNUSEDPARAM -file "*/dkt_l2_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/dkt_gtlb_pkg.sv"
