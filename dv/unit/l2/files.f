+define+DKT_SMALL
+incdir+rtl/lib
-f rtl/lib/dkt_lib.f
rtl/dkt_pkg.sv
rtl/l2/dkt_l2_pkg.sv
rtl/l2/dkt_l2_huge.sv
rtl/l2/dkt_l2_collect.sv
dv/unit/l2/tb_l2.vlt
dv/unit/common/tb_unit_pkg.sv
dv/unit/l2/tb_l2.sv
