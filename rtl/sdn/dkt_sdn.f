rtl/sdn/dkt_sdn_pkg.sv
rtl/sdn/dkt_sdn_link_rx.sv
rtl/sdn/dkt_sdn_link_tx.sv
rtl/sdn/dkt_sdn_hold.sv
rtl/sdn/dkt_sdn_relookup.sv
rtl/sdn/dkt_sdn_track.sv
rtl/sdn/dkt_sdn_tree.sv
rtl/sdn/dkt_sdn_drain.sv
rtl/sdn/dkt_sdn.sv
