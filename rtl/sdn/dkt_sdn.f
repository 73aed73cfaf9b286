rtl/sdn/dkt_sdn.sv
