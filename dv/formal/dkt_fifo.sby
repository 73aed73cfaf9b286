[tasks]
depth4
depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang -D SYNTHESIS -D FORMAL -G WIDTH=3 -G DEPTH=4 --top dkt_fifo_formal dkt_fifo.sv dkt_fifo_formal.sv
depth3: read_slang -D SYNTHESIS -D FORMAL -G WIDTH=3 -G DEPTH=3 --top dkt_fifo_formal dkt_fifo.sv dkt_fifo_formal.sv
prep -top dkt_fifo_formal

[files]
dkt_assert.svh ../../rtl/lib/dkt_assert.svh
dkt_fifo.sv ../../rtl/lib/dkt_fifo.sv
dkt_formal_start.svh
dkt_fifo_formal.sv
