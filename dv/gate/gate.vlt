`verilator_config

// The netlist and the cell models come from the flow and the PDK, so only the testbench is linted.
lint_off -file "*/results/*"
lint_off -file "*/verilog/stdcell/*"
lint_off -rule SPECIFYIGN -file "*/verilog/stdcell/*"
