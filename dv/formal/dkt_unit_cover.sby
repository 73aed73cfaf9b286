[tasks]
wsched
walk_issue
ctx_epochs

[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
wsched: read_slang -D SYNTHESIS -D FORMAL -G WALKERS=2 -G PENDING_ENTRIES=2 -G LANES=2 -G SLOTS=4 --top dkt_wsched_formal dkt_pkg.sv dkt_prefix_or.sv dkt_find_first.sv dkt_any_match.sv dkt_all_done.sv dkt_age_matrix.sv dkt_wsched_pkg.sv dkt_wsched_merge.sv dkt_wsched.sv dkt_wsched_formal.sv
wsched: prep -top dkt_wsched_formal
walk_issue: read_slang -D SYNTHESIS -D FORMAL -G WIDTH=4 --top dkt_walk_issue_formal dkt_prefix_or.sv dkt_any_match.sv dkt_find_first.sv dkt_rr_arb.sv dkt_walk_issue.sv dkt_walk_issue_formal.sv
walk_issue: prep -top dkt_walk_issue_formal
ctx_epochs: read_slang -D SYNTHESIS -D FORMAL -G ENTRIES=2 -G EPOCH_BITS=3 --top dkt_ctx_epochs_formal dkt_pkg.sv dkt_prefix_or.sv dkt_any_match.sv dkt_ctx_epochs.sv dkt_ctx_epochs_formal.sv
ctx_epochs: prep -top dkt_ctx_epochs_formal

[files]
dkt_assert.svh ../../rtl/lib/dkt_assert.svh
dkt_pkg.sv ../../rtl/dkt_pkg.sv
dkt_prefix_or.sv ../../rtl/lib/dkt_prefix_or.sv
dkt_find_first.sv ../../rtl/lib/dkt_find_first.sv
dkt_any_match.sv ../../rtl/lib/dkt_any_match.sv
dkt_all_done.sv ../../rtl/lib/dkt_all_done.sv
dkt_age_matrix.sv ../../rtl/lib/dkt_age_matrix.sv
dkt_rr_arb.sv ../../rtl/lib/dkt_rr_arb.sv
dkt_wsched_pkg.sv ../../rtl/wsched/dkt_wsched_pkg.sv
dkt_wsched_merge.sv ../../rtl/wsched/dkt_wsched_merge.sv
dkt_wsched.sv ../../rtl/wsched/dkt_wsched.sv
dkt_walk_issue.sv ../../rtl/walk/dkt_walk_issue.sv
dkt_ctx_epochs.sv ../../rtl/ctx/dkt_ctx_epochs.sv
dkt_formal_start.svh
dkt_wsched_formal.sv
dkt_walk_issue_formal.sv
dkt_ctx_epochs_formal.sv
