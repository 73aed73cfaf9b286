// dkt_top is built once from this list, as a library that the four instances of tb_tree share

-f rtl/dkt_top.f
dv/tb/tb_lint.vlt
--output-split-cfuncs 3000

// Bound monitors go below. The block is built without the testbench and without --timing, so
// a monitor has no delays and reaches the testbench only through DPI-C imports, whose C side
// is listed in files.f.
dv/tb/tb_arrays_top_monitor.sv
dv/tb/tb_arrays_ctx_monitor.sv
dv/tb/tb_arrays_slice_monitor.sv
dv/tb/tb_arrays_l1_monitor.sv
dv/tb/tb_arrays_walk_monitor.sv
dv/tb/tb_arrays_commit_monitor.sv
dv/tb/tb_arrays_bank_monitor.sv
