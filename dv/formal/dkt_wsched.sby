[tasks]
small
lanes4
odd

[options]
mode prove

[engines]
abc pdr

[script]
small: read_slang -D SYNTHESIS -D FORMAL -G WALKERS=2 -G PENDING_ENTRIES=2 -G LANES=2 -G SLOTS=4 --top dkt_wsched_formal dkt_pkg.sv dkt_prefix_or.sv dkt_find_first.sv dkt_any_match.sv dkt_all_done.sv dkt_age_matrix.sv dkt_wsched_pkg.sv dkt_wsched_merge.sv dkt_wsched.sv dkt_wsched_formal.sv
lanes4: read_slang -D SYNTHESIS -D FORMAL -G WALKERS=2 -G PENDING_ENTRIES=2 -G LANES=4 -G SLOTS=4 --top dkt_wsched_formal dkt_pkg.sv dkt_prefix_or.sv dkt_find_first.sv dkt_any_match.sv dkt_all_done.sv dkt_age_matrix.sv dkt_wsched_pkg.sv dkt_wsched_merge.sv dkt_wsched.sv dkt_wsched_formal.sv
odd: read_slang -D SYNTHESIS -D FORMAL -G WALKERS=3 -G PENDING_ENTRIES=3 -G LANES=2 -G SLOTS=4 --top dkt_wsched_formal dkt_pkg.sv dkt_prefix_or.sv dkt_find_first.sv dkt_any_match.sv dkt_all_done.sv dkt_age_matrix.sv dkt_wsched_pkg.sv dkt_wsched_merge.sv dkt_wsched.sv dkt_wsched_formal.sv
prep -top dkt_wsched_formal

[files]
dkt_assert.svh ../../rtl/lib/dkt_assert.svh
dkt_pkg.sv ../../rtl/dkt_pkg.sv
dkt_prefix_or.sv ../../rtl/lib/dkt_prefix_or.sv
dkt_find_first.sv ../../rtl/lib/dkt_find_first.sv
dkt_any_match.sv ../../rtl/lib/dkt_any_match.sv
dkt_all_done.sv ../../rtl/lib/dkt_all_done.sv
dkt_age_matrix.sv ../../rtl/lib/dkt_age_matrix.sv
dkt_wsched_pkg.sv ../../rtl/wsched/dkt_wsched_pkg.sv
dkt_wsched_merge.sv ../../rtl/wsched/dkt_wsched_merge.sv
dkt_wsched.sv ../../rtl/wsched/dkt_wsched.sv
dkt_formal_start.svh
dkt_wsched_formal.sv
