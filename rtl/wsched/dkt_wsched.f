rtl/wsched/dkt_wsched_pkg.sv
rtl/wsched/dkt_wsched_merge.sv
rtl/wsched/dkt_wsched.sv
