`verilator_config

// The tree environment drives and samples the tb_dut_if of each instance through a virtual
// interface, which lint does not follow. Its shootdown signals stay unused, because tb_link_if
// carries the links.
lint_off -rule UNDRIVEN -file "*tb_dut_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*tb_dut_if.sv"

// The testbench reads only a few parameters of the L2 package, whose RTL users are in the block.
lint_off -rule UNUSEDPARAM -file "*rtl/l2/dkt_l2_pkg.sv"
