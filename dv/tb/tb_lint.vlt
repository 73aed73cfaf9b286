`verilator_config

// The testbench classes sit in include files, several to a file, inside tb_pkg.
lint_off -rule DECLFILENAME -file "*tb_*.svh"

// Lint reports class members and task variables of the testbench as unused
// although the classes read them.
lint_off -rule UNUSEDSIGNAL -file "*tb_*.svh"

// Flits of the idle shootdown links are not checked, only their valid and credit bits.
lint_off -rule UNUSEDSIGNAL -file "*tb_top.sv" -match "*_tx_flit*"

// The classes wait on the interface clock through a virtual interface, which lint does not follow.
lint_off -rule UNUSEDSIGNAL -file "*tb_dut_if.sv" -match "*clk*"

// The array monitors take whole port structs and pass on only the fields that the checks use.
lint_off -rule UNUSEDSIGNAL -file "*tb_arrays_*_monitor.sv"
