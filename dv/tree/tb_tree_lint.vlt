`verilator_config

// The tree environment drives and samples each instance's interface of the array through a
// virtual interface, which lint does not follow, and leaves its shootdown signals to tb_link_if.
lint_off -rule UNDRIVEN -file "*tb_dut_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*tb_dut_if.sv"

// With four instances dkt_top is not inlined, and Verilator then reports function arguments of
// dkt_sdn that share a name with a dkt_top signal. The RTL lint of dkt_top does not report them.
lint_off -rule VARHIDDEN -file "*rtl/sdn/dkt_sdn*.sv" -match "*'fence'*"
lint_off -rule VARHIDDEN -file "*rtl/sdn/dkt_sdn*.sv" -match "*'cmd'*"

// The testbench reads only a few parameters of the L2 package, whose RTL users are in the block.
lint_off -rule UNUSEDPARAM -file "*rtl/l2/dkt_l2_pkg.sv"
