+incdir+rtl/lib
-f rtl/lib/dkt_lib.f
rtl/dkt_pkg.sv
-f rtl/sdn/dkt_sdn.f
dv/unit/sdn/tb_sdn.vlt
dv/unit/common/tb_unit_pkg.sv
dv/unit/sdn/tb_sdn.sv
