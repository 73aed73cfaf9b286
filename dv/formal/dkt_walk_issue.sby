[tasks]
width4
width5
width16

[options]
mode prove

[engines]
abc pdr

[script]
width4: read_slang -D SYNTHESIS -D FORMAL -G WIDTH=4 --top dkt_walk_issue_formal dkt_prefix_or.sv dkt_any_match.sv dkt_find_first.sv dkt_rr_arb.sv dkt_walk_issue.sv dkt_walk_issue_formal.sv
width5: read_slang -D SYNTHESIS -D FORMAL -G WIDTH=5 --top dkt_walk_issue_formal dkt_prefix_or.sv dkt_any_match.sv dkt_find_first.sv dkt_rr_arb.sv dkt_walk_issue.sv dkt_walk_issue_formal.sv
width16: read_slang -D SYNTHESIS -D FORMAL -G WIDTH=16 --top dkt_walk_issue_formal dkt_prefix_or.sv dkt_any_match.sv dkt_find_first.sv dkt_rr_arb.sv dkt_walk_issue.sv dkt_walk_issue_formal.sv
prep -top dkt_walk_issue_formal

[files]
dkt_assert.svh ../../rtl/lib/dkt_assert.svh
dkt_prefix_or.sv ../../rtl/lib/dkt_prefix_or.sv
dkt_any_match.sv ../../rtl/lib/dkt_any_match.sv
dkt_find_first.sv ../../rtl/lib/dkt_find_first.sv
dkt_rr_arb.sv ../../rtl/lib/dkt_rr_arb.sv
dkt_walk_issue.sv ../../rtl/walk/dkt_walk_issue.sv
dkt_formal_start.svh
dkt_walk_issue_formal.sv
