[tasks]
credits2
credits3_latency1
credits4_latency2

[options]
mode prove

[engines]
abc pdr

[script]
credits2: read_slang -D SYNTHESIS -D FORMAL -G CREDITS=2 -G LATENCY=0 -I . --top dkt_sdn_link_formal dkt_pkg.sv dkt_fifo.sv dkt_sdn_link_tx.sv dkt_sdn_link_rx.sv dkt_sdn_link_formal.sv
credits3_latency1: read_slang -D SYNTHESIS -D FORMAL -G CREDITS=3 -G LATENCY=1 -I . --top dkt_sdn_link_formal dkt_pkg.sv dkt_fifo.sv dkt_sdn_link_tx.sv dkt_sdn_link_rx.sv dkt_sdn_link_formal.sv
credits4_latency2: read_slang -D SYNTHESIS -D FORMAL -G CREDITS=4 -G LATENCY=2 -I . --top dkt_sdn_link_formal dkt_pkg.sv dkt_fifo.sv dkt_sdn_link_tx.sv dkt_sdn_link_rx.sv dkt_sdn_link_formal.sv
prep -top dkt_sdn_link_formal

[files]
dkt_assert.svh ../../rtl/lib/dkt_assert.svh
dkt_pkg.sv ../../rtl/dkt_pkg.sv
dkt_fifo.sv ../../rtl/lib/dkt_fifo.sv
dkt_sdn_link_tx.sv ../../rtl/sdn/dkt_sdn_link_tx.sv
dkt_sdn_link_rx.sv ../../rtl/sdn/dkt_sdn_link_rx.sv
dkt_formal_start.svh
dkt_sdn_link_formal.sv
