rtl/scrub/dkt_scrub_pkg.sv
rtl/scrub/dkt_scrub.sv
