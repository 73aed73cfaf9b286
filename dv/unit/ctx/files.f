dv/unit/ctx/waivers.vlt
+incdir+rtl/lib
-f rtl/lib/dkt_lib.f
rtl/dkt_pkg.sv
-f rtl/ctx/dkt_ctx.f
rtl/l2/dkt_l2_pkg.sv
rtl/wc/dkt_gtlb_pkg.sv
-f rtl/scrub/dkt_scrub.f
dv/unit/common/tb_unit_pkg.sv
dv/unit/ctx/tb_ctx.sv
