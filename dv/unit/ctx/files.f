dv/unit/ctx/waivers.vlt
+incdir+rtl/lib
-f rtl/lib/dkt_lib.f
rtl/dkt_pkg.sv
-f rtl/ctx/dkt_ctx.f
-f rtl/scrub/dkt_scrub.f
dv/unit/ctx/tb_ctx.sv
