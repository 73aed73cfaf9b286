+define+DKT_SMALL
+define+TB_NO_TAPS
rtl/dkt_pkg.sv
rtl/l2/dkt_l2_pkg.sv
dv/tb/tb_lint.vlt
dv/tb/tb_rules.vlt
dv/gate/gate.vlt
--output-split-cfuncs 3000
+incdir+dv/tb
dv/model/dkt_model.c
dv/model/dkt_model_dpi.c
dv/model/test_model.c
dv/tb/tb_arrays.c
-CFLAGS -DDKT_MODEL_NO_MAIN
dv/tb/tb_dut_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_rules_monitor.sv
dv/tb/tb_top.sv
syn/fakeram_models.sv
