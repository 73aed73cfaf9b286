[tasks]
width2
width3
width5
width8
width13

[options]
mode prove

[engines]
abc pdr

[script]
width2: read_slang -D SYNTHESIS -D FORMAL -G WIDTH=2 --top dkt_reduce_formal dkt_prefix_or.sv dkt_any_match.sv dkt_all_done.sv dkt_find_first.sv dkt_reduce_formal.sv
width3: read_slang -D SYNTHESIS -D FORMAL -G WIDTH=3 --top dkt_reduce_formal dkt_prefix_or.sv dkt_any_match.sv dkt_all_done.sv dkt_find_first.sv dkt_reduce_formal.sv
width5: read_slang -D SYNTHESIS -D FORMAL -G WIDTH=5 --top dkt_reduce_formal dkt_prefix_or.sv dkt_any_match.sv dkt_all_done.sv dkt_find_first.sv dkt_reduce_formal.sv
width8: read_slang -D SYNTHESIS -D FORMAL -G WIDTH=8 --top dkt_reduce_formal dkt_prefix_or.sv dkt_any_match.sv dkt_all_done.sv dkt_find_first.sv dkt_reduce_formal.sv
width13: read_slang -D SYNTHESIS -D FORMAL -G WIDTH=13 --top dkt_reduce_formal dkt_prefix_or.sv dkt_any_match.sv dkt_all_done.sv dkt_find_first.sv dkt_reduce_formal.sv
prep -top dkt_reduce_formal

[files]
dkt_assert.svh ../../rtl/lib/dkt_assert.svh
dkt_prefix_or.sv ../../rtl/lib/dkt_prefix_or.sv
dkt_any_match.sv ../../rtl/lib/dkt_any_match.sv
dkt_all_done.sv ../../rtl/lib/dkt_all_done.sv
dkt_find_first.sv ../../rtl/lib/dkt_find_first.sv
dkt_reduce_formal.sv
