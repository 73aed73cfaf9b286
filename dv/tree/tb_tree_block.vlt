`verilator_config

// The wrapper of the separately built dkt_top updates every output from every input in one
// call, so the links between the instances look like combinational loops. The flat build of
// the tree, which sees the registers, finds none.
lint_off -rule UNOPTFLAT -file "*dv/tree/tb_tree.sv"
lint_off -rule UNOPTFLAT -file "*/dkt_top/dkt_top.sv"
