+incdir+rtl/lib
-f rtl/lib/dkt_lib.f
rtl/dkt_pkg.sv
-f rtl/pte/dkt_pte.f
-f rtl/l1/dkt_l1.f
-f rtl/l2/dkt_l2.f
-f rtl/ctx/dkt_ctx.f
-f rtl/wsched/dkt_wsched.f
-f rtl/walk/dkt_walk.f
-f rtl/wc/dkt_wc.f
-f rtl/scrub/dkt_scrub.f
-f rtl/sdn/dkt_sdn.f
rtl/dkt_top.sv
