rtl/l2/dkt_l2_pkg.sv
rtl/l2/dkt_l2_front.sv
rtl/l2/dkt_l2_probe.sv
rtl/l2/dkt_l2_ram_port.sv
rtl/l2/dkt_l2_bank.sv
rtl/l2/dkt_l2_huge.sv
rtl/l2/dkt_l2_collect.sv
rtl/l2/dkt_l2.sv
