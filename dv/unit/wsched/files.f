+incdir+rtl/lib
-f rtl/lib/dkt_lib.f
rtl/dkt_pkg.sv
-f rtl/wsched/dkt_wsched.f
dv/unit/wsched/tb_wsched.vlt
dv/unit/common/tb_unit_pkg.sv
dv/unit/wsched/tb_wsched.sv
