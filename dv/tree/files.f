// dkt_top comes from block.f, so only the packages that the testbench reads are here
rtl/dkt_pkg.sv
rtl/l2/dkt_l2_pkg.sv
dv/tb/tb_lint.vlt
dv/tree/tb_tree_lint.vlt
dv/tree/tb_tree_block.vlt
--output-split-cfuncs 3000
+incdir+dv/tb
+incdir+dv/tree
dv/model/dkt_model.c
dv/model/dkt_model_dpi.c
dv/model/test_model.c
dv/tree/tb_tree_main.cpp
dv/tb/tb_arrays.c
-CFLAGS -DDKT_MODEL_NO_MAIN
dv/tb/tb_dut_if.sv
dv/tb/tb_pkg.sv
dv/tree/tb_link_if.sv
dv/tree/tb_tree_pkg.sv
dv/tb/tb_rules.vlt
dv/tb/tb_rules_monitor.sv
dv/tree/tb_tree.sv
