rtl/wc/dkt_wc_pkg.sv
rtl/wc/dkt_gtlb_pkg.sv
rtl/wc/dkt_wc_array.sv
rtl/wc/dkt_vswc.sv
rtl/wc/dkt_gwc.sv
rtl/wc/dkt_gtlb_probe.sv
rtl/wc/dkt_gtlb_fill.sv
rtl/wc/dkt_gtlb.sv
