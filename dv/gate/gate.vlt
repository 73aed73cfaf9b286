`verilator_config

// The netlist and the cell models come from the flow and the PDK, so only the testbench is linted.
lint_off -file "*/results/*"
lint_off -file "*/verilog/stdcell/*"
lint_off -rule SPECIFYIGN -file "*/verilog/stdcell/*"

// The split netlist and the wrappers of its blocks are generated as well.
lint_off -file "*/netlist/parts/*"
lint_off -file "*/netlist/blocks/*"

// Each block wrapper updates every output from every input in one call, so paths between the
// blocks look like combinational loops.
lint_off -rule UNOPTFLAT -file "*/netlist/*"
lint_off -rule UNOPTFLAT -file "*/verilog/stdcell/*"

// The flop models take the names of the PDK cells and are kept in one file.
lint_off -rule DECLFILENAME -file "*/seq_cells.sv"

// The netlist build reads the L2 package only for the types and functions of the testbench.
lint_off -rule UNUSEDPARAM -file "*/dkt_l2_pkg.sv"
