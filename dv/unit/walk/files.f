+incdir+rtl/lib
-f rtl/lib/dkt_lib.f
rtl/dkt_pkg.sv
-f rtl/pte/dkt_pte.f
-f rtl/walk/dkt_walk.f
dv/unit/walk/tb_walk.vlt
dv/unit/common/tb_unit_pkg.sv
dv/unit/walk/tb_walk.sv
