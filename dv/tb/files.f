-f rtl/dkt_top.f
dv/tb/tb_lint.vlt
--output-split-cfuncs 3000
+incdir+dv/tb
dv/model/dkt_model.c
dv/model/dkt_model_dpi.c
dv/model/test_model.c
dv/tb/tb_arrays.c
-CFLAGS -DDKT_MODEL_NO_MAIN
dv/tb/tb_dut_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_rules.vlt
dv/tb/tb_rules_monitor.sv
dv/tb/tb_rules_taps.sv
dv/tb/tb_top.sv
dv/tb/tb_l2_req_monitor.sv
dv/tb/tb_forced_monitor.sv
dv/tb/tb_l2_probe_monitor.sv
dv/tb/tb_l2_guard_monitor.sv
dv/tb/tb_epoch_monitor.sv
dv/tb/tb_sweep_monitor.sv
dv/tb/tb_scrub_share_monitor.sv
dv/tb/tb_commit_share_monitor.sv
dv/tb/tb_note_monitor.sv
dv/tb/tb_hold_monitor.sv
dv/tb/tb_arrays_top_monitor.sv
dv/tb/tb_arrays_ctx_monitor.sv
dv/tb/tb_arrays_slice_monitor.sv
dv/tb/tb_arrays_l1_monitor.sv
dv/tb/tb_arrays_walk_monitor.sv
dv/tb/tb_arrays_commit_monitor.sv
dv/tb/tb_arrays_bank_monitor.sv
