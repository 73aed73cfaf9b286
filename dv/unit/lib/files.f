+define+DKT_ASAP7_MACROS
+incdir+rtl/lib
-f rtl/lib/dkt_lib.f
syn/fakeram_models.sv
dv/unit/common/tb_unit_pkg.sv
dv/unit/lib/tb_lib.sv
