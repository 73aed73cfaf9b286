`verilator_config

// The rule monitors keep their package and several small modules in one file, and read only the
// fields of the port structs that their rules name.
lint_off -rule DECLFILENAME -file "*tb_rules_*.sv"
lint_off -rule UNUSEDSIGNAL -file "*tb_rules_*.sv"
lint_off -rule UNUSEDPARAM -file "*tb_rules_*.sv"
