rtl/pte/dkt_pte_pkg.sv
rtl/pte/dkt_pte.sv
