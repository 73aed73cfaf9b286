-f rtl/dkt_top.f
dv/tb/tb_lint.vlt
--output-split-cfuncs 3000
+incdir+dv/tb
dv/model/dkt_model.c
dv/model/dkt_model_dpi.c
dv/model/test_model.c
-CFLAGS -DDKT_MODEL_NO_MAIN
dv/tb/tb_dut_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_top.sv
dv/tb/tb_l2_req_monitor.sv
dv/tb/tb_l2_probe_monitor.sv
dv/tb/tb_epoch_monitor.sv
dv/tb/tb_hold_monitor.sv
