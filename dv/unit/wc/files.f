+incdir+rtl/lib
+incdir+dv/unit/wc
-f rtl/lib/dkt_lib.f
rtl/dkt_pkg.sv
-f rtl/wc/dkt_wc.f
rtl/l2/dkt_l2_pkg.sv
rtl/l2/dkt_l2_ram_port.sv
rtl/l2/dkt_l2_bank.sv
dv/unit/wc/tb_wc.vlt
dv/unit/common/tb_unit_pkg.sv
dv/unit/wc/tb_wc.sv
